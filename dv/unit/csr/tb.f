-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_csr_ctrl.sv
rtl/atc_csr_region.sv
rtl/atc_csr_fault.sv
rtl/atc_csr.sv
rtl/check/atc_csr_chk.sv
rtl/check/atc_csr_bind.sv
dv/unit/csr/tb_atc_csr.sv
