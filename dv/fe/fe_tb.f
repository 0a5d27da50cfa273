+incdir+rtl/common
rtl/thb_pkg.sv
-f rtl/common.f
-f rtl/fe.f
dv/fe/thb_fe_tb.sv
formal/thb_fe_props.sv
formal/thb_fe_props_bind.sv
formal/thb_fe_lock_props.sv
formal/thb_fe_lock_props_bind.sv
