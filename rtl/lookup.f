rtl/lookup/thb_lookup_pkg.sv
rtl/lookup/thb_lookup_issue.sv
rtl/lookup/thb_lookup_line.sv
rtl/lookup/thb_lookup_rank.sv
rtl/lookup/thb_lookup_rl_lane.sv
rtl/lookup/thb_lookup_rl.sv
rtl/lookup/thb_lookup_step.sv
rtl/lookup/thb_lookup_reply.sv
rtl/lookup/thb_lookup.sv
