# LOOP MARGIN ON THE BENCH PLANT
# The range set over its counts and periods, every set of the random tests at
# the eight phases and the period those tests run, then the eight-phase set
# against the closed-loop peak bound of the compensator note
TESTS += loop_margin
loop_margin.top := cmd
loop_margin.f := python3 dv/model/loop_margin.py --range 8 --periods 160 640 1067 --bound 45 && python3 dv/model/loop_margin.py --sets dv/tests/cases/random_coefficients.txt --counts 8 --periods 640 --bound 45 && python3 dv/model/loop_margin.py 20 7253 -7235 120229 -54884 --counts 8 12 --periods 160 640 1067 --bound 45 --peak 1.2 && echo TEST PASSED
loop_margin.builds := default
