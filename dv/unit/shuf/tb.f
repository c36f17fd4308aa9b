-f rtl/atc_base.f
rtl/atc_shuf_ops.sv
rtl/atc_shuf_commit.sv
rtl/atc_shuf.sv
rtl/check/atc_shuf_chk.sv
rtl/check/atc_shuf_bind.sv
dv/unit/shuf/tb_atc_shuf.sv
