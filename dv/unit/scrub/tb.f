-f rtl/atc_base.f
-f rtl/ram/atc_ram_models.f
rtl/atc_scrub_note.sv
rtl/atc_scrub_compare.sv
rtl/atc_scrub_report.sv
rtl/atc_scrub_walk.sv
rtl/atc_scrub.sv
rtl/check/atc_scrub_chk.sv
rtl/check/atc_scrub_bind.sv
dv/unit/scrub/tb_atc_scrub.sv
