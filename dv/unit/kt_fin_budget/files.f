+incdir+rtl/
rtl/kt_pkg.sv
rtl/kt_ram_2p.sv
-f dv/models/models.f
rtl/kt_fin_pkg.sv
rtl/kt_fin_mul.sv
rtl/kt_fin_norm.sv
rtl/kt_fin_div.sv
rtl/kt_fin_sqrt.sv
rtl/kt_fin_round.sv
rtl/kt_fin_unit.sv
rtl/kt_fin.sv
dv/unit/kt_fin/kt_fin_tb_pkg.sv
dv/unit/kt_fin_budget/tb_kt_fin_budget.sv
