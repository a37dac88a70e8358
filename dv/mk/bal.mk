# BALANCE ROUNDS AGAINST AN INTEGER MODEL
TESTS += bal_unit
bal_unit.top := tb_bal
bal_unit.f := dv/unit/bal/tb_bal.f
