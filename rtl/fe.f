rtl/fe/thb_fe_pkg.sv
rtl/fe/thb_fe_tag_table.sv
rtl/fe/thb_fe_lock_exec.sv
rtl/fe/thb_fe_lock_table.sv
rtl/fe/thb_fe_lookup_issue.sv
rtl/fe/thb_fe_rsp.sv
rtl/fe/thb_fe.sv
