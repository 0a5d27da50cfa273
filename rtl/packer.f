rtl/packer/thb_packer_pkg.sv
rtl/packer/thb_packer_sort.sv
rtl/packer/thb_packer_issue.sv
rtl/packer/thb_packer_pb.sv
rtl/packer/thb_packer_out.sv
rtl/packer/thb_packer_snap.sv
rtl/packer/thb_packer_walk.sv
rtl/packer/thb_packer_stream.sv
rtl/packer/thb_packer.sv
