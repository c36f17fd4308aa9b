+incdir+dv/tb
+define+ATC_TB_NETLIST
rtl/atc_pkg.sv
-f rtl/ram/atc_ram_macros.f
dv/tb/atc_tcam_model.sv
dv/tb/atc_tb_ram_access.sv
dv/tb/atc_tb_top.sv
