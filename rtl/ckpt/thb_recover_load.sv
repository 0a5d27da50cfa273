// Recovery, commit record and image
//
// The image size U comes from the configuration in three cycles of shifts and
// adds. We then read the OOB of unit U in both checkpoint areas and keep the
// valid record with the larger generation. Its image is read back into DRAM
// region by region, up to 64 reads in flight.
module thb_recover_load
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Counts, region bases and sizes and the area size are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic       start_i,
    input logic       size_i,
    input logic [1:0] step_i,
    input logic       record_i,
    input logic       image_i,

    // Reads through the top's command register
    output logic                             req_valid_o,
    output thb_flash_op_e                    req_op_o,
    output logic           [       PuaW-1:0] req_pua_o,
    output logic           [      AddrW-1:0] req_addr_o,
    output logic           [FlashLocalW-1:0] req_tag_o,
    input  logic                             req_take_i,
    input  logic                             cpl_valid_i,
    // Only the status and, for records, the record fields are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t                   cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic area_fits_o,
    output logic record_done_o,
    output logic record_found_o,
    output logic image_done_o,
    output logic image_fail_o,

    // The record taken
    output logic                               area_o,
    output logic [  CkptGenW-1:0]              gen_o,
    output logic [NumStreams-1:0][   SeqW-1:0] start_seq_o,
    output logic [NumStreams-1:0][  SlotW-1:0] start_slot_o,
    output logic [NumStreams-1:0][SerialW-1:0] floor_o,
    output logic [NumStreams-1:0][SerialW-1:0] serial_next_o,
    output logic [      SeqW-1:0]              seq_next_o,

    output logic work_o
);

  `include "thb_assert.svh"

  localparam int unsigned UnitsW = 32;
  localparam int unsigned NumFlashTags = 64;
  localparam int unsigned TagIdxW = $clog2(NumFlashTags);
  localparam int unsigned NumRegions = 4;
  localparam int unsigned RegionW = 3;
  localparam int unsigned HeapPerMetaW = 13;
  localparam int unsigned MetaCapW = 23;
  localparam int unsigned MetaEntriesW = MetaCapW + 1;
  localparam logic [AddrW-1:0] UnitBytes = AddrW'(PuBytes);

  // ---------------------------------------------------------------------------
  // Image size
  // ---------------------------------------------------------------------------
  // The heap metadata region holds 64 bytes per 8 KiB of heap, capped at 2^23
  // entries, which is 2^23 / 64 units.
  logic [      UnitsW-1:0] dir_units_q;
  logic [      UnitsW-1:0] heap_units_q;
  logic [      UnitsW-1:0] meta_units_q;
  logic [      UnitsW-1:0] block_units_q;
  logic [      UnitsW-1:0] sum_low_q;
  logic [      UnitsW-1:0] sum_high_q;
  logic [      UnitsW-1:0] image_units_q;
  logic [        PbnW-1:0] area1_first_q;
  logic [        PbnW-1:0] record_pb_q   [2];
  logic                    area_fits_q;
  logic [MetaEntriesW-1:0] meta_entries;

  assign meta_entries = cfg_i.heap_size[AddrW-1:HeapPerMetaW+MetaCapW] != '0 ?
      MetaEntriesW'(1 << MetaCapW) : MetaEntriesW'(cfg_i.heap_size[HeapPerMetaW+MetaCapW-1:HeapPerMetaW]);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dir_units_q   <= (UnitsW'(cfg_i.lb_count) + UnitsW'(1023)) >> 10;
      heap_units_q  <= UnitsW'((41'(cfg_i.heap_size) + 41'd4095) >> 12);
      meta_units_q  <= (UnitsW'(meta_entries) + UnitsW'(63)) >> 6;
      block_units_q <= (UnitsW'(cfg_i.pb_count) + UnitsW'(127)) >> 7;
      area1_first_q <= cfg_i.pb_count + cfg_i.ckpt_area_pbs;
    end
    if (size_i) begin
      unique case (step_i)
        2'd0: begin
          sum_low_q  <= dir_units_q + heap_units_q;
          sum_high_q <= meta_units_q + block_units_q;
        end
        2'd1: begin
          image_units_q <= sum_low_q + sum_high_q;
        end
        default: begin
          record_pb_q[0] <= cfg_i.pb_count + PbnW'(image_units_q >> PosW);
          record_pb_q[1] <= area1_first_q + PbnW'(image_units_q >> PosW);
          area_fits_q    <= (image_units_q >> PosW) < UnitsW'(cfg_i.ckpt_area_pbs) &&
              cfg_i.ckpt_area_pbs != '0;
        end
      endcase
    end
  end

  assign area_fits_o = area_fits_q;

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  logic [NumFlashTags-1:0] tag_busy_q;
  logic [     TagIdxW-1:0] cpl_tag;

  assign cpl_tag = cpl_i.id[TagIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      for (int tag = 0; tag < NumFlashTags; tag++) begin
        if (req_take_i && req_tag_o[TagIdxW-1:0] == TagIdxW'(tag)) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (cpl_valid_i && cpl_tag == TagIdxW'(tag)) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit record
  // ---------------------------------------------------------------------------
  logic [1:0] record_issued_q;
  logic [1:0] record_cpls_q;
  logic       record_found_q;
  logic       record_valid;
  logic       record_take;

  assign record_valid = cpl_i.status == FlashOk && cpl_i.oob.stream == StreamCkpt &&
      cpl_i.oob.slots[7].lpn == CkptMagic && cpl_i.oob.slots[3].src_pua == PuaW'(image_units_q);
  assign record_take = record_i && cpl_valid_i && record_valid &&
      (!record_found_q || cpl_i.oob.seq > gen_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_issued_q <= '0;
      record_cpls_q   <= '0;
      record_found_q  <= 1'b0;
    end else if (start_i) begin
      record_issued_q <= '0;
      record_cpls_q   <= '0;
      record_found_q  <= 1'b0;
    end else if (record_i) begin
      if (req_take_i) begin
        record_issued_q <= record_issued_q + 1'b1;
      end
      if (cpl_valid_i) begin
        record_cpls_q <= record_cpls_q + 1'b1;
      end
      if (record_take) begin
        record_found_q <= 1'b1;
      end
    end
  end

  // Floor of a stream: the serial of its start when the start is valid,
  // otherwise the serial its next PB will get
  always_ff @(posedge clk_i) begin
    if (record_take) begin
      area_o     <= cpl_tag[0];
      gen_o      <= cpl_i.oob.seq;
      seq_next_o <= cpl_i.oob.slots[3].lpn[SeqW-1:0];
      for (int s = 0; s < NumStreams; s++) begin
        start_seq_o[s] <= cpl_i.oob.slots[s].lpn[SeqW-1:0];
        start_slot_o[s] <= cpl_i.oob.slots[s].src_slot;
        serial_next_o[s] <= cpl_i.oob.slots[4+s].lpn[SerialW-1:0];
        floor_o[s]       <= cpl_i.oob.slots[s].src_pua[SerialW] ? cpl_i.oob.slots[s].src_pua[SerialW-1:0] :
            cpl_i.oob.slots[4+s].lpn[SerialW-1:0];
      end
    end
  end

  assign record_done_o  = record_cpls_q == 2'd2;
  assign record_found_o = record_found_q;

  // ---------------------------------------------------------------------------
  // Image reads
  // ---------------------------------------------------------------------------
  logic [RegionW-1:0] region_q;
  logic [ UnitsW-1:0] region_left_q;
  logic [  AddrW-1:0] image_addr_q;
  logic [   PbnW-1:0] image_pb_q;
  logic [   PosW-1:0] image_unit_q;
  logic [TagIdxW-1:0] image_tag_q;
  logic               image_fail_q;
  logic               image_advance;
  logic [  AddrW-1:0] region_base;
  logic [ UnitsW-1:0] region_units;

  always_comb begin
    unique case (region_q)
      RegionW'(0): begin
        region_base  = cfg_i.dir_base;
        region_units = dir_units_q;
      end
      RegionW'(1): begin
        region_base  = cfg_i.heap_base;
        region_units = heap_units_q;
      end
      RegionW'(2): begin
        region_base  = cfg_i.heap_meta_base;
        region_units = meta_units_q;
      end
      default: begin
        region_base  = cfg_i.block_base;
        region_units = block_units_q;
      end
    endcase
  end

  assign image_advance = image_i && region_q != RegionW'(NumRegions) && region_left_q == '0;

  // region_q points at the next region to load. Its base and size come from
  // the mux in the cycle before that region's first read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q      <= '0;
      region_left_q <= '0;
      image_addr_q  <= '0;
      image_pb_q    <= '0;
      image_unit_q  <= '0;
      image_tag_q   <= '0;
      image_fail_q  <= 1'b0;
    end else begin
      if (record_i) begin
        region_q      <= '0;
        region_left_q <= '0;
        image_pb_q    <= area_o ? area1_first_q : cfg_i.pb_count;
        image_unit_q  <= '0;
        image_fail_q  <= 1'b0;
      end else if (image_advance) begin
        region_q      <= region_q + 1'b1;
        region_left_q <= region_units;
        image_addr_q  <= region_base;
      end else if (image_i && req_take_i) begin
        region_left_q <= region_left_q - 1'b1;
        image_addr_q  <= image_addr_q + UnitBytes;
        image_unit_q  <= image_unit_q + 1'b1;
        image_tag_q   <= image_tag_q + 1'b1;
        if (image_unit_q == '1) begin
          image_pb_q <= image_pb_q + 1'b1;
        end
      end
      if (image_i && cpl_valid_i && cpl_i.status != FlashOk) begin
        image_fail_q <= 1'b1;
      end
    end
  end

  // A read taken into the command register already holds its tag
  assign image_done_o = region_q == RegionW'(NumRegions) && region_left_q == '0 && tag_busy_q == '0;
  assign image_fail_o = image_fail_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  always_comb begin
    req_valid_o = 1'b0;
    req_op_o    = FlashReadOob;
    req_pua_o   = {record_pb_q[record_issued_q[0]], image_units_q[PosW-1:0]};
    req_addr_o  = image_addr_q;
    req_tag_o   = FlashLocalW'(record_issued_q[0]);
    if (record_i) begin
      req_valid_o = record_issued_q != 2'd2 && area_fits_q;
    end else if (image_i) begin
      req_valid_o = region_left_q != '0 && !tag_busy_q[image_tag_q];
      req_op_o    = FlashReadDram;
      req_pua_o   = {image_pb_q, image_unit_q};
      req_tag_o   = FlashLocalW'(image_tag_q);
    end
  end

  assign work_o = start_i || size_i || image_advance || req_take_i || cpl_valid_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(take_requested, req_take_i |-> req_valid_o)
  `THB_ASSERT(tag_free_at_issue, req_take_i |-> !tag_busy_q[req_tag_o[TagIdxW-1:0]])
  `THB_ASSERT(cpl_outstanding, cpl_valid_i |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(two_records, record_cpls_q <= 2'd2 && record_issued_q <= 2'd2)
  `THB_COVER(both_records_valid, record_take && record_found_q)
  `THB_COVER(image_tags_exhausted, image_i && region_left_q != '0 && tag_busy_q[image_tag_q])
  `THB_COVER(image_crosses_pb, image_i && req_take_i && image_unit_q == '1)

endmodule
