-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_cmdq_addr.sv
rtl/atc_cmdq_fetch.sv
rtl/atc_cmdq_cpl.sv
rtl/atc_cmdq.sv
rtl/check/atc_cmdq_chk.sv
rtl/check/atc_cmdq_bind.sv
dv/unit/cmdq/tb_atc_cmdq.sv
