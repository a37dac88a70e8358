dv/unit/host/tb_host_serial.sv
