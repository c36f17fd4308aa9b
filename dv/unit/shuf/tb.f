-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_shuf_cmd.sv
rtl/atc_shuf_ops.sv
rtl/atc_shuf_commit.sv
rtl/atc_shuf_move.sv
rtl/atc_shuf_flush.sv
rtl/atc_shuf_repair.sv
rtl/atc_shuf_report.sv
rtl/atc_shuf_route.sv
rtl/atc_shuf_swap.sv
rtl/atc_shuf.sv
rtl/check/atc_shuf_chk.sv
rtl/check/atc_shuf_order_chk.sv
rtl/check/atc_shuf_swap_chk.sv
rtl/check/atc_shuf_bind.sv
dv/unit/shuf/tb_atc_shuf.sv
