-f rtl/ram/atc_ram_macros.f
rtl/ram/models/atc_ram_tile_backdoor.sv
rtl/ram/models/atc_ram_backdoor.sv
rtl/ram/models/atc_ram_backdoor_bind.sv
