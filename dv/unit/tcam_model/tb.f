rtl/atc_pkg.sv
dv/tb/atc_tcam_model.sv
dv/unit/tcam_model/tb_atc_tcam_model.sv
