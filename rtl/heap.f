+incdir+rtl/common
rtl/heap/thb_heap_pkg.sv
rtl/heap/thb_heap_stacks.sv
rtl/heap/thb_heap_port.sv
rtl/heap/thb_heap_pick.sv
rtl/heap/thb_heap_seq.sv
rtl/heap/thb_heap_props.sv
rtl/heap/thb_heap.sv
