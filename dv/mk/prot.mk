# PROTECTION AGAINST THE MODEL, TWO SEEDS, AND ONE WITH THE RAILS ENABLED
TESTS += prot_unit prot_unit_b
prot_unit.top := tb_prot
prot_unit.f := dv/unit/prot/tb_prot.f
prot_unit.args := +seed=1 +cycles=200000
prot_unit_b.top := tb_prot
prot_unit_b.f := dv/unit/prot/tb_prot.f
prot_unit_b.args := +seed=77 +cycles=200000
prot_unit_vin.top := tb_prot
prot_unit_vin.f := dv/unit/prot/tb_prot.f
prot_unit_vin.args := +seed=3 +cycles=200000 +enable
TESTS += prot_unit_vin
# RETRY LIMIT LOWERED BELOW THE COUNT OF A HICCUPING RAIL
prot_unit_retry.top := tb_prot
prot_unit_retry.f := dv/unit/prot/tb_prot.f
prot_unit_retry.args := +retry_lower +cycles=20000
TESTS += prot_unit_retry
# A START THAT FINDS THE LOG SLOT OF ITS RAIL TAKEN, WHICH NEEDS RAIL 1
prot_unit_slot.top := tb_prot
prot_unit_slot.f := dv/unit/prot/tb_prot.f
prot_unit_slot.args := +log_slot +cycles=20000
prot_unit_slot.builds := default
TESTS += prot_unit_slot
