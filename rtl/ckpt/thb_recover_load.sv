// Recovery, commit record and image
//
// The image size U and the record unit R come from the configuration in three
// cycles of shifts and adds. We then read both record copies in up to five
// candidate PBs of each area, keep the newest valid copy of each area and
// refuse to go on when an unreadable candidate could be a newer record. The
// chosen image is read back into DRAM region by region, passing over the PBs
// on its skip list, up to 64 reads in flight. An image that a later attempt
// overwrote sends us once to the other area's copy.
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

    // Skip lists of the newest valid copy of each area, zero without one
    output logic [1:0][CkptSkipMax-1:0][PbnW:0] skip_o,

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
  // Candidates j = 0 to 4 cover a record behind up to four skipped PBs
  localparam int unsigned NumCandidates = CkptSkipMax + 1;
  localparam int unsigned CandW = 3;

  typedef logic [CkptSkipMax-1:0][PbnW:0] skip_list_t;

  // ---------------------------------------------------------------------------
  // Image size
  // ---------------------------------------------------------------------------
  // The heap metadata region holds 64 bytes per 8 KiB of heap, capped at 2^23
  // entries, which is 2^23 / 64 units. The copies move to the next PB when
  // the image ends at unit 1,022 of a PB. The area's place is registered at
  // the start, because the configuration arrives late.
  logic [      UnitsW-1:0] dir_units_q;
  logic [      UnitsW-1:0] heap_units_q;
  logic [      UnitsW-1:0] meta_units_q;
  logic [      UnitsW-1:0] block_units_q;
  logic [      UnitsW-1:0] sum_low_q;
  logic [      UnitsW-1:0] sum_high_q;
  logic [      UnitsW-1:0] image_units_q;
  logic [        PbnW-1:0] area0_first_q;
  logic [        PbnW-1:0] area_pbs_q;
  logic [        PbnW-1:0] area1_first_q;
  logic [        PbnW-1:0] record_pb;
  logic [        PbnW-1:0] record_offset_q;
  logic [        PosW-1:0] record_pos_q;
  logic [       CandW-1:0] last_cand_q;
  logic                    area_fits_q;
  logic [MetaEntriesW-1:0] meta_entries;
  logic [        PbnW-1:0] room;

  assign meta_entries = cfg_i.heap_size[AddrW-1:HeapPerMetaW+MetaCapW] != '0 ?
      MetaEntriesW'(1 << MetaCapW) : MetaEntriesW'(cfg_i.heap_size[HeapPerMetaW+MetaCapW-1:HeapPerMetaW]);
  assign record_pb = PbnW'(image_units_q >> PosW) + PbnW'(image_units_q[PosW-1:0] == '1);
  assign room = area_pbs_q - record_pb - 1'b1;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dir_units_q   <= (UnitsW'(cfg_i.lb_count) + UnitsW'(1023)) >> 10;
      heap_units_q  <= UnitsW'((41'(cfg_i.heap_size) + 41'd4095) >> 12);
      meta_units_q  <= (UnitsW'(meta_entries) + UnitsW'(63)) >> 6;
      block_units_q <= (UnitsW'(cfg_i.pb_count) + UnitsW'(127)) >> 7;
      area1_first_q <= cfg_i.pb_count + cfg_i.ckpt_area_pbs;
      area0_first_q <= cfg_i.pb_count;
      area_pbs_q    <= cfg_i.ckpt_area_pbs;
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
          record_offset_q <= record_pb;
          record_pos_q <= image_units_q[PosW-1:0] + PosW'(image_units_q[PosW-1:0] == '1);
          area_fits_q <= area_pbs_q != '0 && {1'b0, record_pb} + 1'b1 < {1'b0, area_pbs_q};
          last_cand_q     <= room >= PbnW'(NumCandidates - 1) ? CandW'(NumCandidates - 1) :
              CandW'(room);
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
  // Candidate reads
  // ---------------------------------------------------------------------------
  // Candidate j of area a sits in the area's PB record_offset + j, and the tag
  // {a, j, copy} tells a completion where it was read.
  logic             cand_area_q;
  logic [CandW-1:0] cand_index_q;
  logic             cand_copy_q;
  logic             cand_issued_q;
  logic [ PbnW-1:0] cand_pb_q;
  logic             cand_take;

  assign cand_take = record_i && req_take_i;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cand_area_q   <= 1'b0;
      cand_index_q  <= '0;
      cand_copy_q   <= 1'b0;
      cand_issued_q <= 1'b0;
    end else if (size_i && step_i == 2'd2) begin
      cand_pb_q <= area0_first_q + record_pb;
    end else if (cand_take) begin
      cand_copy_q <= !cand_copy_q;
      if (cand_copy_q) begin
        if (cand_index_q != last_cand_q) begin
          cand_index_q <= cand_index_q + 1'b1;
          cand_pb_q    <= cand_pb_q + 1'b1;
        end else if (!cand_area_q) begin
          cand_area_q  <= 1'b1;
          cand_index_q <= '0;
          cand_pb_q    <= area1_first_q + record_offset_q;
        end else begin
          cand_issued_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit record
  // ---------------------------------------------------------------------------
  // A copy is valid when its own skip list places it where it was read:
  // exactly j listed offsets below record_offset + j and none equal to it.
  // The newest valid copy of each area is kept with its pair and its list.
  // Completions are registered first, because the check and the choice are
  // too long for the cycle in which they arrive.
  // Only the record's fields of the check and the load are read
  // verilator lint_off UNUSEDSIGNAL
  thb_ckpt_record_t                                                      record_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                                  rec_valid_q;
  logic              [        CandW+1:0]                                 rec_tag_q;
  thb_flash_status_e                                                     rec_status_q;
  logic              [NumCandidates-1:0][         PbnW-1:0]              cand_offset;
  logic                                                                  cpl_area;
  logic              [        CandW-1:0]                                 cpl_index;
  logic                                                                  cpl_copy;
  logic              [         PbnW-1:0]                                 cpl_offset;
  skip_list_t                                                            cpl_skip;
  logic              [        CandW-1:0]                                 cpl_below;
  logic                                                                  cpl_on_list;
  logic                                                                  record_valid;
  logic                                                                  unreadable;
  logic              [              1:0]                                 record_take;

  logic              [              5:0]                                 record_issued_q;
  logic              [              5:0]                                 record_cpls_q;
  logic                                                                  record_settled_q;
  logic                                                                  record_done_q;
  logic              [              1:0]                                 found_q;
  logic              [              1:0][     CkptGenW-1:0]              best_gen_q;
  logic              [              1:0][        CandW-1:0]              best_index_q;
  skip_list_t        [              1:0]                                 best_skip_q;
  logic              [              1:0][   NumStreams-1:0][   SeqW-1:0] best_start_seq_q;
  logic              [              1:0][   NumStreams-1:0][  SlotW-1:0] best_start_slot_q;
  logic              [              1:0][   NumStreams-1:0][SerialW-1:0] best_floor_q;
  logic              [              1:0][   NumStreams-1:0][SerialW-1:0] best_serial_next_q;
  logic              [              1:0][         SeqW-1:0]              best_seq_next_q;
  // Unreadable and erased reads by area, candidate and copy
  logic              [              1:0][NumCandidates-1:0][        1:0] unreadable_q;
  logic              [              1:0][NumCandidates-1:0][        1:0] erased_q;
  logic                                                                  lost_q;
  logic                                                                  area_q;
  logic                                                                  image_restart;

  always_comb begin
    for (int j = 0; j < NumCandidates; j++) begin
      cand_offset[j] = record_offset_q + PbnW'(j);
    end
  end

  assign cpl_offset = record_offset_q + PbnW'(cpl_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= record_i && cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_i && cpl_valid_i) begin
      record_q     <= thb_ckpt_record_t'(cpl_i.oob);
      rec_tag_q    <= cpl_tag[CandW+1:0];
      rec_status_q <= cpl_i.status;
    end
  end

  assign cpl_area  = rec_tag_q[CandW+1];
  assign cpl_index = rec_tag_q[CandW:1];
  assign cpl_copy  = rec_tag_q[0];
  assign cpl_skip  = record_q.skip;

  always_comb begin
    cpl_below   = '0;
    cpl_on_list = 1'b0;
    for (int i = 0; i < CkptSkipMax; i++) begin
      if (cpl_skip[i][PbnW]) begin
        cpl_below += CandW'(cpl_skip[i][PbnW-1:0] < cpl_offset);
        cpl_on_list |= cpl_skip[i][PbnW-1:0] == cpl_offset;
      end
    end
  end

  assign record_valid = rec_status_q == FlashOk && record_q.stream == StreamCkpt &&
      record_q.magic == CkptMagic && record_q.units == image_units_q &&
      record_q.copy == cpl_copy && cpl_below == cpl_index && !cpl_on_list;
  assign unreadable = rec_status_q != FlashOk && rec_status_q != FlashErased;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      record_take[a] = record_i && rec_valid_q && record_valid && cpl_area == 1'(a) &&
          (!found_q[a] || CkptGenW'(record_q.generation) > best_gen_q[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_issued_q  <= '0;
      record_cpls_q    <= '0;
      record_settled_q <= 1'b0;
      record_done_q    <= 1'b0;
      found_q          <= '0;
      unreadable_q     <= '0;
      erased_q         <= '0;
    end else if (start_i) begin
      record_issued_q  <= '0;
      record_cpls_q    <= '0;
      record_settled_q <= 1'b0;
      record_done_q    <= 1'b0;
      found_q          <= '0;
      unreadable_q     <= '0;
      erased_q         <= '0;
    end else if (record_i) begin
      if (req_take_i) begin
        record_issued_q <= record_issued_q + 1'b1;
      end
      if (cpl_valid_i) begin
        record_cpls_q <= record_cpls_q + 1'b1;
      end
      if (rec_valid_q) begin
        unreadable_q[cpl_area][cpl_index][cpl_copy] <= unreadable;
        erased_q[cpl_area][cpl_index][cpl_copy] <= rec_status_q == FlashErased;
      end
      for (int a = 0; a < 2; a++) begin
        if (record_take[a]) begin
          found_q[a] <= 1'b1;
        end
      end
      record_settled_q <= cand_issued_q && record_cpls_q == record_issued_q && !cpl_valid_i &&
          !rec_valid_q;
      record_done_q <= record_settled_q;
    end
  end

  // Floor of a stream: the serial of its start when the start is valid,
  // otherwise the serial its next PB will get
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 2; a++) begin
      if (record_take[a]) begin
        best_gen_q[a]      <= CkptGenW'(record_q.generation);
        best_index_q[a]    <= cpl_index;
        best_skip_q[a]     <= cpl_skip;
        best_seq_next_q[a] <= record_q.seq_next;
        for (int s = 0; s < NumStreams; s++) begin
          best_start_seq_q[a][s] <= record_q.start[s].seq;
          best_start_slot_q[a][s] <= record_q.start[s].slot;
          best_serial_next_q[a][s] <= record_q.serial_next[s];
          best_floor_q[a][s]       <= record_q.start[s].valid ? record_q.start[s].serial :
              record_q.serial_next[s];
        end
      end
    end
  end

  // Once every read is in, an unreadable read is harmless when its area's
  // newest copy came from the same pair or skipped that PB, or when it is a
  // copy 0 whose copy 1 reads erased. Any other could be a newer record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
      area_q <= 1'b0;
    end else if (record_i && record_settled_q && !record_done_q) begin
      logic lost;
      lost = 1'b0;
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < NumCandidates; j++) begin
          logic explained_pb;
          explained_pb = found_q[a] && best_index_q[a] == CandW'(j);
          for (int i = 0; i < CkptSkipMax; i++) begin
            explained_pb |= found_q[a] && best_skip_q[a][i][PbnW] &&
                best_skip_q[a][i][PbnW-1:0] == cand_offset[j];
          end
          for (int c = 0; c < 2; c++) begin
            if (unreadable_q[a][j][c] && !explained_pb && !(c == 0 && erased_q[a][j][1])) begin
              lost = 1'b1;
            end
          end
        end
      end
      lost_q <= lost;
      area_q <= found_q[1] && (!found_q[0] || best_gen_q[1] > best_gen_q[0]);
    end else if (image_i && image_restart) begin
      area_q <= !area_q;
    end
  end

  assign record_done_o  = record_done_q;
  assign record_found_o = found_q != '0 && !lost_q;

  assign area_o         = area_q;
  assign gen_o          = best_gen_q[area_q];
  assign start_seq_o    = best_start_seq_q[area_q];
  assign start_slot_o   = best_start_slot_q[area_q];
  assign floor_o        = best_floor_q[area_q];
  assign serial_next_o  = best_serial_next_q[area_q];
  assign seq_next_o     = best_seq_next_q[area_q];

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      skip_o[a] = found_q[a] ? best_skip_q[a] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Image reads
  // ---------------------------------------------------------------------------
  // An erased unit, or one of a later generation, shows that a later attempt
  // wrote this area after the record, so the record never was the newest
  // committed one. We then read the image once more with the other area's
  // copy. Any other bad read fails the image.
  logic [RegionW-1:0] region_q;
  logic [ UnitsW-1:0] region_left_q;
  logic [  AddrW-1:0] image_addr_q;
  logic [   PbnW-1:0] image_offset_q;
  logic [   PbnW-1:0] image_pb_q;
  logic [   PosW-1:0] image_unit_q;
  logic [TagIdxW-1:0] image_tag_q;
  logic               image_fail_q;
  logic               image_later_q;
  logic               second_pass_q;
  logic               image_advance;
  logic               image_listed;
  logic               image_skip;
  logic               image_end;
  logic               image_init;
  logic               cpl_good;
  logic               cpl_later;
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

  always_comb begin
    image_listed = 1'b0;
    for (int i = 0; i < CkptSkipMax; i++) begin
      image_listed |= best_skip_q[area_q][i][PbnW] &&
          best_skip_q[area_q][i][PbnW-1:0] == image_offset_q;
    end
  end

  assign cpl_good = cpl_i.status == FlashOk && cpl_i.oob.stream == StreamCkpt &&
      CkptGenW'(cpl_i.oob.seq) == gen_o;
  assign cpl_later = cpl_i.status == FlashErased || (cpl_i.status == FlashOk &&
      cpl_i.oob.stream == StreamCkpt && CkptGenW'(cpl_i.oob.seq) > gen_o);

  assign image_advance = image_i && region_q != RegionW'(NumRegions) && region_left_q == '0;
  assign image_skip = image_i && image_listed && region_left_q != '0;
  assign image_end = image_i && region_q == RegionW'(NumRegions) && region_left_q == '0 &&
      tag_busy_q == '0;
  assign image_restart = image_end && image_later_q && !image_fail_q && !second_pass_q &&
      found_q[!area_q];
  assign image_init = record_i || image_restart;

  // region_q points at the next region to load. Its base and size come from
  // the mux in the cycle before that region's first read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q       <= '0;
      region_left_q  <= '0;
      image_addr_q   <= '0;
      image_offset_q <= '0;
      image_pb_q     <= '0;
      image_unit_q   <= '0;
      image_tag_q    <= '0;
      image_fail_q   <= 1'b0;
      image_later_q  <= 1'b0;
      second_pass_q  <= 1'b0;
    end else begin
      if (image_init) begin
        region_q       <= '0;
        region_left_q  <= '0;
        image_offset_q <= '0;
        image_pb_q     <= (area_q ^ image_restart) ? area1_first_q : area0_first_q;
        image_unit_q   <= '0;
        image_later_q  <= 1'b0;
        second_pass_q  <= image_restart;
      end else if (image_advance) begin
        region_q      <= region_q + 1'b1;
        region_left_q <= region_units;
        image_addr_q  <= region_base;
      end else if (image_skip) begin
        image_offset_q <= image_offset_q + 1'b1;
        image_pb_q     <= image_pb_q + 1'b1;
      end else if (image_i && req_take_i) begin
        region_left_q <= region_left_q - 1'b1;
        image_addr_q  <= image_addr_q + UnitBytes;
        image_unit_q  <= image_unit_q + 1'b1;
        image_tag_q   <= image_tag_q + 1'b1;
        if (image_unit_q == '1) begin
          image_offset_q <= image_offset_q + 1'b1;
          image_pb_q     <= image_pb_q + 1'b1;
        end
      end

      if (record_i) begin
        image_fail_q <= 1'b0;
      end else if (image_i && cpl_valid_i) begin
        if (cpl_later) begin
          image_later_q <= 1'b1;
        end else if (!cpl_good) begin
          image_fail_q <= 1'b1;
        end
      end
    end
  end

  // A read taken into the command register already holds its tag
  assign image_done_o = image_end && !image_restart;
  assign image_fail_o = image_fail_q || image_later_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  always_comb begin
    req_valid_o = 1'b0;
    req_op_o    = FlashReadOob;
    req_pua_o   = {cand_pb_q, record_pos_q + PosW'(cand_copy_q)};
    req_addr_o  = image_addr_q;
    req_tag_o   = FlashLocalW'({cand_area_q, cand_index_q, cand_copy_q});
    if (record_i) begin
      req_valid_o = !cand_issued_q && area_fits_q;
    end else if (image_i) begin
      req_valid_o = region_left_q != '0 && !image_listed && !tag_busy_q[image_tag_q];
      req_op_o    = FlashReadDram;
      req_pua_o   = {image_pb_q, image_unit_q};
      req_tag_o   = FlashLocalW'(image_tag_q);
    end
  end

  assign work_o = start_i || size_i || image_advance || image_skip || image_restart ||
      req_take_i || cpl_valid_i || rec_valid_q || (record_i && (record_settled_q || record_cpls_q ==
      record_issued_q)) || (record_i && record_done_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(take_requested, req_take_i |-> req_valid_o)
  `THB_ASSERT(tag_free_at_issue, req_take_i |-> !tag_busy_q[req_tag_o[TagIdxW-1:0]])
  `THB_ASSERT(cpl_outstanding, cpl_valid_i |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(candidates_fit, record_issued_q <= 6'(4 * NumCandidates))
  `THB_COVER(both_records_valid, record_take != '0 && found_q != '0)
  `THB_COVER(record_lost, record_i && record_done_q && lost_q)
  `THB_COVER(copy_after_skip, record_take != '0 && cpl_index != '0)
  `THB_COVER(image_restarted, image_restart)
  `THB_COVER(image_skips_pb, image_skip)
  `THB_COVER(image_tags_exhausted, image_i && region_left_q != '0 && tag_busy_q[image_tag_q])
  `THB_COVER(image_crosses_pb, image_i && req_take_i && image_unit_q == '1)

endmodule
