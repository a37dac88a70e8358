TESTS += host_directed
host_directed.top := tb_host
host_directed.f := dv/unit/host/host.f
host_directed.args := +test=directed +seed=1

TESTS += host_random
host_random.top := tb_host
host_random.f := dv/unit/host/host.f
host_random.args := +test=random +seed=7 +count=20000

TESTS += host_random_b
host_random_b.top := tb_host
host_random_b.f := dv/unit/host/host.f
host_random_b.args := +test=random +seed=1234 +count=20000

TESTS += host_header
host_header.top := cmd
host_header.f := python3 scripts/gen_regs_header.py > $$TEST_DIR/vgv_regs.h && cmp $$TEST_DIR/vgv_regs.h sw/vgv_regs.h && gcc -fsyntax-only -Wall -Werror -x c sw/vgv_regs.h && echo TEST PASSED
host_header.builds := default

TESTS += host_serial
host_serial.top := tb_host_serial
host_serial.f := dv/unit/host/host_serial.f
host_serial.args := +test=serial
