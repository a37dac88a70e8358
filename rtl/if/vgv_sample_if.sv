// Trimmed error samples and sense health per rail.
interface vgv_sample_if;
  import vgv_pkg::*;

  logic [NUM_RAILS-1:0] valid;  // one-cycle strobe at n+1
  err_t [NUM_RAILS-1:0] err;  // the only copy of the sample
  logic [NUM_RAILS-1:0] stale;  // no sample within the window
  logic [NUM_RAILS-1:0] sense_fault;  // consecutive stale windows

  modport afe(output valid, err, stale, sense_fault);
  modport sink(input valid, err, stale, sense_fault);
endinterface
