-f rtl/atc_top.f
-f rtl/atc_chk.f
dv/tb/atc_tcam_model.sv
dv/tb/atc_tb_top.sv
