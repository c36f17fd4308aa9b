-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_arb_expect.sv
rtl/atc_arb_sweep.sv
rtl/atc_arb.sv
rtl/check/atc_arb_chk.sv
rtl/check/atc_arb_bind.sv
dv/unit/arb/tb_atc_arb.sv
