# LOOP MARGIN ON THE BENCH PLANT
# The range set over its counts and periods, then every set of the random
# tests at the eight phases and the period those tests run, each with its
# closed-loop peak
TESTS += loop_margin
loop_margin.top := cmd
loop_margin.f := python3 dv/model/loop_margin.py --range 8 --periods 160 640 1067 --bound 45 && python3 dv/model/loop_margin.py --sets dv/tests/cases/random_coefficients.txt --counts 8 --periods 640 --bound 45 && echo TEST PASSED
loop_margin.builds := default
