rtl/scrub/thb_scrub_pkg.sv
rtl/scrub/thb_scrub_scan.sv
rtl/scrub/thb_scrub_lookup.sv
rtl/scrub/thb_scrub_reads.sv
rtl/scrub/thb_scrub_out.sv
rtl/scrub/thb_scrub.sv
