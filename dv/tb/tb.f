-f rtl/bnv.f
-f rtl/sva/bnv_sva.f
+incdir+dv/tb
dv/model/bnv_model_pkg.sv
dv/model/bnv_model.c
dv/tb/tb_cfg_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_port_check.sv
dv/tb/tb_top.sv
