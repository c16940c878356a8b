+define+SOL_LLC_SET_BITS=12
-f rtl/sol_common.f
rtl/sol_reloc_bitmap.sv
rtl/sol_reloc_slot.sv
rtl/sol_reloc.sv
dv/unit/reloc/tb_reloc.sv
