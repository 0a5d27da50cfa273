rtl/flash/thb_flash.sv
