+incdir+rtl/common
rtl/blocks/thb_blocks_pkg.sv
rtl/blocks/thb_blocks_div.sv
rtl/blocks/thb_blocks_intake.sv
rtl/blocks/thb_blocks_decide.sv
rtl/blocks/thb_blocks_bitmap.sv
rtl/blocks/thb_blocks_list.sv
rtl/blocks/thb_blocks.sv
