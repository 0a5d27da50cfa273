// Recovery, commit record and image
//
// The image size U and its PB count I come from the configuration in three
// cycles of shifts and adds. We read the head of each of the four anchor PBs
// in parallel to find the active anchor, the used one with the largest first
// generation, and then walk it to its first erased unit, up to 64 reads in
// flight, taking its newest record. The walk is retired in unit order, which
// counts the unreadable units behind the newest record. The image is then
// read back along its chain of PBs into DRAM region by region.
module thb_recover_load
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // Counts, region bases and sizes and the checkpoint switch are read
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
    // Only the status and the record or image fields are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t                   cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic ckpt_on_o,
    output logic record_done_o,
    output logic record_found_o,
    output logic image_done_o,
    output logic image_fail_o,

    // The record taken
    output logic [   CkptGenW-1:0]              gen_o,
    output logic [ NumStreams-1:0][   SeqW-1:0] start_seq_o,
    output logic [ NumStreams-1:0][  SlotW-1:0] start_slot_o,
    output logic [ NumStreams-1:0][SerialW-1:0] floor_o,
    output logic [ NumStreams-1:0][SerialW-1:0] serial_next_o,
    output logic [       SeqW-1:0]              seq_next_o,
    output logic [CkptAnchorW-1:0]              anchor_o,
    output logic [         PosW:0]              write_o,
    output logic [CkptAnchors-1:0]              anchor_bad_o,
    output logic [  CkptAnchorW:0]              next_o,
    output logic [       PbnW-1:0]              image_pbs_o,

    // Image PBs of the record, one a cycle as the chain is read
    output logic                 image_valid_o,
    output logic [CkptListW-1:0] image_index_o,
    output logic [     PbnW-1:0] image_pbn_o,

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
  localparam int unsigned WalkW = PosW + 1;
  localparam logic [AddrW-1:0] UnitBytes = AddrW'(PuBytes);
  localparam logic [WalkW-1:0] WalkEnd = WalkW'(1 << PosW);

  typedef enum logic [1:0] {
    KindUnreadable,
    KindErased,
    KindValid
  } kind_e;

  typedef enum logic [1:0] {
    HeadReading,
    HeadUsed,
    HeadEmpty,
    HeadSuspect
  } head_e;

  typedef struct packed {
    kind_e               kind;
    logic [CkptGenW-1:0] gen;
  } walk_entry_t;

  // ---------------------------------------------------------------------------
  // Image size
  // ---------------------------------------------------------------------------
  // The heap metadata region holds 64 bytes per 8 KiB of heap, capped at 2^23
  // entries, which is 2^23 / 64 units
  logic [      UnitsW-1:0] dir_units_q;
  logic [      UnitsW-1:0] heap_units_q;
  logic [      UnitsW-1:0] meta_units_q;
  logic [      UnitsW-1:0] block_units_q;
  logic [      UnitsW-1:0] sum_low_q;
  logic [      UnitsW-1:0] sum_high_q;
  logic [      UnitsW-1:0] image_units_q;
  logic [        PbnW-1:0] image_pbs_q;
  logic [        PbnW-1:0] anchor_first_q;
  logic [        PbnW-1:0] pb_count_q;
  logic                    ckpt_on_q;
  logic [MetaEntriesW-1:0] meta_entries;

  assign meta_entries = cfg_i.heap_size[AddrW-1:HeapPerMetaW+MetaCapW] != '0 ?
      MetaEntriesW'(1 << MetaCapW) : MetaEntriesW'(cfg_i.heap_size[HeapPerMetaW+MetaCapW-1:HeapPerMetaW]);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dir_units_q    <= (UnitsW'(cfg_i.lb_count) + UnitsW'(1023)) >> 10;
      heap_units_q   <= UnitsW'((41'(cfg_i.heap_size) + 41'd4095) >> 12);
      meta_units_q   <= (UnitsW'(meta_entries) + UnitsW'(63)) >> 6;
      block_units_q  <= (UnitsW'(cfg_i.pb_count) + UnitsW'(127)) >> 7;
      anchor_first_q <= cfg_i.pb_count;
      pb_count_q     <= cfg_i.pb_count;
      ckpt_on_q      <= cfg_i.ckpt_on;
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
          image_pbs_q <= PbnW'((image_units_q + UnitsW'(1023)) >> PosW);
        end
      endcase
    end
  end

  assign ckpt_on_o   = ckpt_on_q;
  assign image_pbs_o = image_pbs_q;

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  logic [NumFlashTags-1:0] tag_busy_q;
  logic [     TagIdxW-1:0] cpl_tag;
  logic [       TagIdxW:0] outstanding_q;

  assign cpl_tag = cpl_i.id[TagIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q    <= '0;
      outstanding_q <= '0;
    end else begin
      for (int tag = 0; tag < NumFlashTags; tag++) begin
        if (req_take_i && req_tag_o[TagIdxW-1:0] == TagIdxW'(tag)) begin
          tag_busy_q[tag] <= 1'b1;
        end else if (cpl_valid_i && cpl_tag == TagIdxW'(tag)) begin
          tag_busy_q[tag] <= 1'b0;
        end
      end
      outstanding_q <= outstanding_q + (TagIdxW + 1)'(req_take_i) - (TagIdxW + 1)'(cpl_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Record completions
  // ---------------------------------------------------------------------------
  // Completions are registered first, because the checks of a record are too
  // long for the cycle in which it arrives. A unit is valid when it is a
  // record of this configuration; anything else that is not erased counts
  // as unreadable.
  // Only the record's fields of the checks and the load are read
  // verilator lint_off UNUSEDSIGNAL
  thb_ckpt_record_t                record_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                            rec_valid_q;
  logic              [TagIdxW-1:0] rec_tag_q;
  thb_flash_status_e               rec_status_q;
  kind_e                           rec_kind;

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
      rec_tag_q    <= cpl_tag;
      rec_status_q <= cpl_i.status;
    end
  end

  always_comb begin
    rec_kind = KindUnreadable;
    if (rec_status_q == FlashErased) begin
      rec_kind = KindErased;
    end else if (rec_status_q == FlashOk && record_q.stream == StreamCkpt &&
                 record_q.magic == CkptMagic && record_q.units == image_units_q &&
                 record_q.image_pbs == image_pbs_q) begin
      rec_kind = KindValid;
    end
  end

  // ---------------------------------------------------------------------------
  // Anchor heads
  // ---------------------------------------------------------------------------
  // Units 0, 1, 2 and so on of each anchor, one read in flight per anchor on
  // tag a, until one reads valid or erased or unit 1,023 has been read
  logic                                  heads_q;
  head_e [CkptAnchors-1:0]               head_state_q;
  logic  [CkptAnchors-1:0][    PosW-1:0] head_unit_q;
  logic  [CkptAnchors-1:0]               head_sent_q;
  logic  [CkptAnchors-1:0][         1:0] head_bad_q;
  logic  [CkptAnchors-1:0][CkptGenW-1:0] head_gen_q;
  logic  [CkptAnchors-1:0]               head_want;
  logic  [CkptAnchorW-1:0]               head_pick;
  logic                                  head_any;
  logic                                  heads_done;
  logic                                  head_take;
  logic                                  head_cpl;
  logic  [CkptAnchorW-1:0]               head_cpl_anchor;

  always_comb begin
    for (int a = 0; a < CkptAnchors; a++) begin
      head_want[a] = heads_q && head_state_q[a] == HeadReading && !head_sent_q[a];
    end
    head_any  = head_want != '0;
    head_pick = '0;
    for (int a = CkptAnchors - 1; a >= 0; a--) begin
      if (head_want[a]) begin
        head_pick = CkptAnchorW'(a);
      end
    end
  end

  assign heads_done = heads_q && outstanding_q == '0 && !rec_valid_q &&
      head_state_q[0] != HeadReading && head_state_q[1] != HeadReading &&
      head_state_q[2] != HeadReading && head_state_q[3] != HeadReading;
  assign head_take = record_i && heads_q && req_take_i;
  assign head_cpl = heads_q && rec_valid_q;
  assign head_cpl_anchor = rec_tag_q[CkptAnchorW-1:0];

  // An erased unit ends the head as empty after at most one unreadable unit,
  // and as suspect after two or more
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < CkptAnchors; a++) begin
        head_state_q[a] <= HeadReading;
      end
      head_unit_q <= '0;
      head_sent_q <= '0;
      head_bad_q  <= '0;
      head_gen_q  <= '0;
    end else if (start_i) begin
      for (int a = 0; a < CkptAnchors; a++) begin
        head_state_q[a] <= HeadReading;
      end
      head_unit_q <= '0;
      head_sent_q <= '0;
      head_bad_q  <= '0;
    end else begin
      if (head_take) begin
        head_sent_q[head_pick] <= 1'b1;
      end
      if (head_cpl) begin
        head_sent_q[head_cpl_anchor] <= 1'b0;
        unique case (rec_kind)
          KindValid: begin
            head_state_q[head_cpl_anchor] <= HeadUsed;
            head_gen_q[head_cpl_anchor]   <= CkptGenW'(record_q.generation);
          end
          KindErased: begin
            head_state_q[head_cpl_anchor] <= head_bad_q[head_cpl_anchor] == 2'd2 ? HeadSuspect :
                HeadEmpty;
          end
          default: begin
            head_bad_q[head_cpl_anchor] <= head_bad_q[head_cpl_anchor] == 2'd2 ? 2'd2 :
                head_bad_q[head_cpl_anchor] + 1'b1;
            if (head_unit_q[head_cpl_anchor] == '1) begin
              head_state_q[head_cpl_anchor] <= HeadSuspect;
            end else begin
              head_unit_q[head_cpl_anchor] <= head_unit_q[head_cpl_anchor] + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active anchor
  // ---------------------------------------------------------------------------
  // The used anchor with the largest first generation, chosen in the cycle
  // after the heads are in, from registered generations
  logic                   walk_q;
  logic [CkptAnchorW-1:0] active_q;
  logic                   choose;
  logic                   active_found;
  logic [CkptAnchorW-1:0] active;

  // The choice is registered every cycle and used once the heads have been
  // done for a cycle, since the compare chain is too long to load the walk
  logic                   heads_settled_q;
  logic                   active_found_q;
  logic [CkptAnchorW-1:0] active_next_q;

  assign choose = record_i && heads_done && heads_settled_q;

  always_comb begin
    active_found = 1'b0;
    active       = '0;
    for (int a = 0; a < CkptAnchors; a++) begin
      if (head_state_q[a] == HeadUsed && (!active_found || head_gen_q[a] > head_gen_q[active])) begin
        active_found = 1'b1;
        active       = CkptAnchorW'(a);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_q  <= 1'b0;
      walk_q   <= 1'b0;
      active_q <= '0;
    end else if (start_i) begin
      heads_q <= 1'b1;
      walk_q  <= 1'b0;
    end else if (choose) begin
      heads_q  <= 1'b0;
      walk_q   <= active_found_q;
      active_q <= active_next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_settled_q <= 1'b0;
      active_found_q  <= 1'b0;
      active_next_q   <= '0;
    end else begin
      heads_settled_q <= heads_done && !start_i;
      active_found_q  <= active_found;
      active_next_q   <= active;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk of the active anchor
  // ---------------------------------------------------------------------------
  // Unit u reads with tag u mod 64, which stays busy until the unit is
  // retired in order. Reads stop once any unit has read erased, so at most 63
  // units past the first erased one are read, and those are ignored.
  logic        [       WalkW-1:0] walk_issue_q;
  logic        [       WalkW-1:0] walk_pos_q;
  logic        [       WalkW-1:0] walk_end_q;
  logic                           walk_erased_q;
  logic                           walk_ended_q;
  logic        [NumFlashTags-1:0] walk_done_q;
  logic                           walk_want;
  logic        [       WalkW-1:0] walk_window;
  logic                           walk_take;
  logic                           walk_cpl;
  logic                           retire_re;
  logic                           retire_q;
  walk_entry_t                    retire_entry;
  walk_entry_t                    walk_wdata;
  logic                           walk_finished;

  assign walk_window = walk_issue_q - walk_pos_q;
  assign walk_want = walk_q && walk_issue_q != WalkEnd && !walk_erased_q && !walk_ended_q &&
      walk_window < WalkW'(NumFlashTags);
  assign walk_take = record_i && walk_q && req_take_i;
  assign walk_cpl = walk_q && rec_valid_q;

  assign walk_wdata.kind = rec_kind;
  assign walk_wdata.gen = CkptGenW'(record_q.generation);

  thb_ram_1r1w #(
      .Depth(NumFlashTags),
      .Width($bits(walk_entry_t))
  ) u_walk (
      .clk_i,
      .re_i   (retire_re),
      .raddr_i(walk_pos_q[TagIdxW-1:0]),
      .rdata_o(retire_entry),
      .we_i   (walk_cpl),
      .waddr_i(rec_tag_q),
      .wdata_i(walk_wdata)
  );

  // One unit is retired every other cycle: the read, then its outcome
  assign retire_re = walk_q && !walk_ended_q && !retire_q && walk_pos_q != walk_issue_q &&
      walk_done_q[walk_pos_q[TagIdxW-1:0]];

  // Newest generation in unit order, and the unreadable units behind its
  // last copy
  logic                walk_best_valid_q;
  logic [CkptGenW-1:0] walk_best_q;
  logic [         1:0] behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_issue_q      <= '0;
      walk_pos_q        <= '0;
      walk_end_q        <= WalkEnd;
      walk_erased_q     <= 1'b0;
      walk_ended_q      <= 1'b0;
      walk_done_q       <= '0;
      retire_q          <= 1'b0;
      walk_best_valid_q <= 1'b0;
      walk_best_q       <= '0;
      behind_q          <= '0;
    end else if (start_i) begin
      walk_issue_q      <= '0;
      walk_pos_q        <= '0;
      walk_end_q        <= WalkEnd;
      walk_erased_q     <= 1'b0;
      walk_ended_q      <= 1'b0;
      walk_done_q       <= '0;
      retire_q          <= 1'b0;
      walk_best_valid_q <= 1'b0;
      behind_q          <= '0;
    end else begin
      retire_q <= retire_re;
      if (walk_take) begin
        walk_issue_q <= walk_issue_q + 1'b1;
        walk_done_q[walk_issue_q[TagIdxW-1:0]] <= 1'b0;
      end
      if (walk_cpl) begin
        walk_done_q[rec_tag_q] <= 1'b1;
        if (rec_kind == KindErased) begin
          walk_erased_q <= 1'b1;
        end
      end
      if (retire_q) begin
        walk_pos_q <= walk_pos_q + 1'b1;
        unique case (retire_entry.kind)
          KindValid: begin
            if (!walk_best_valid_q || retire_entry.gen > walk_best_q) begin
              walk_best_valid_q <= 1'b1;
              walk_best_q       <= retire_entry.gen;
              behind_q          <= '0;
            end else if (retire_entry.gen == walk_best_q) begin
              behind_q <= '0;
            end
          end
          KindErased: begin
            walk_ended_q <= 1'b1;
            walk_end_q   <= walk_pos_q;
          end
          default: begin
            behind_q <= behind_q == 2'd2 ? 2'd2 : behind_q + 1'b1;
          end
        endcase
        if (walk_pos_q == WalkEnd - 1'b1 && retire_entry.kind != KindErased) begin
          walk_ended_q <= 1'b1;
        end
      end
    end
  end

  assign walk_finished = walk_q && walk_ended_q && outstanding_q == '0 && !rec_valid_q;

  // The record itself is taken as completions arrive: the lowest unit of the
  // largest generation. It must be the one the ordered walk found, before the
  // first erased unit, or the log is not as the search expects.
  logic                walk_take_record;
  logic                best_valid_q;
  logic [CkptGenW-1:0] best_gen_q;
  logic [    PosW-1:0] best_unit_q;
  logic [    PosW-1:0] rec_unit;

  // The unit of a completion is the one issued last on its tag
  assign rec_unit = PosW'(walk_issue_q - WalkW'(TagIdxW'(walk_issue_q[TagIdxW-1:0] - rec_tag_q - 1'b1)) - 1'b1);

  assign walk_take_record = walk_cpl && rec_kind == KindValid &&
      (!best_valid_q || CkptGenW'(record_q.generation) > best_gen_q ||
       (CkptGenW'(record_q.generation) == best_gen_q && rec_unit < best_unit_q));

  logic [ NumStreams-1:0][   SeqW-1:0] best_start_seq_q;
  logic [ NumStreams-1:0][  SlotW-1:0] best_start_slot_q;
  logic [ NumStreams-1:0][SerialW-1:0] best_floor_q;
  logic [ NumStreams-1:0][SerialW-1:0] best_serial_next_q;
  logic [       SeqW-1:0]              best_seq_next_q;
  logic [       PbnW-1:0]              best_head_q;
  logic [CkptAnchors-1:0]              best_anchor_bad_q;
  logic [  CkptAnchorW:0]              best_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else if (start_i) begin
      best_valid_q <= 1'b0;
    end else if (walk_take_record) begin
      best_valid_q <= 1'b1;
    end
  end

  // Floor of a stream: the serial of its start when the start is valid,
  // otherwise the serial its next PB will get
  always_ff @(posedge clk_i) begin
    if (walk_take_record) begin
      best_gen_q        <= CkptGenW'(record_q.generation);
      best_unit_q       <= rec_unit;
      best_seq_next_q   <= record_q.seq_next;
      best_head_q       <= record_q.image_head;
      best_anchor_bad_q <= record_q.anchor_bad;
      best_next_q       <= {record_q.next_ready, record_q.next_anchor};
      for (int s = 0; s < NumStreams; s++) begin
        best_start_seq_q[s] <= record_q.start[s].seq;
        best_start_slot_q[s] <= record_q.start[s].slot;
        best_serial_next_q[s] <= record_q.serial_next[s];
        best_floor_q[s]       <= record_q.start[s].valid ? record_q.start[s].serial :
            record_q.serial_next[s];
      end
    end
  end

  // The verdict, one cycle after the walk has ended. A prepared anchor that
  // the record names and that reads suspect may hold newer records.
  logic record_done_q;
  logic found_q;
  logic named_suspect;

  assign named_suspect = best_next_q[CkptAnchorW] && head_state_q[best_next_q[CkptAnchorW-1:0]] ==
      HeadSuspect && !best_anchor_bad_q[best_next_q[CkptAnchorW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_done_q <= 1'b0;
      found_q       <= 1'b0;
    end else if (start_i) begin
      record_done_q <= 1'b0;
      found_q       <= 1'b0;
    end else if (record_i && !record_done_q) begin
      if (choose && !active_found_q) begin
        record_done_q <= 1'b1;
      end else if (walk_finished) begin
        record_done_q <= 1'b1;
        found_q <= walk_best_valid_q && best_valid_q && best_gen_q == walk_best_q &&
            WalkW'(best_unit_q) < walk_end_q && behind_q < 2'd2 && !named_suspect &&
            best_head_q < pb_count_q;
      end
    end
  end

  assign record_done_o  = record_done_q;
  assign record_found_o = found_q;

  assign gen_o          = best_gen_q;
  assign start_seq_o    = best_start_seq_q;
  assign start_slot_o   = best_start_slot_q;
  assign floor_o        = best_floor_q;
  assign serial_next_o  = best_serial_next_q;
  assign seq_next_o     = best_seq_next_q;
  assign anchor_o       = active_q;
  assign write_o        = walk_end_q;
  assign anchor_bad_o   = best_anchor_bad_q;
  assign next_o         = best_next_q;

  // ---------------------------------------------------------------------------
  // Image reads
  // ---------------------------------------------------------------------------
  // Image unit u is unit u mod 1,024 of image PB u / 1,024. PB k + 1 is named
  // by any unit of PB k that reads OK, and the reads in flight never span
  // more than two PBs, so a parity bit per tag tells which one a completion
  // belongs to.
  logic                [     RegionW-1:0] region_q;
  logic                [      UnitsW-1:0] region_left_q;
  logic                [       AddrW-1:0] image_addr_q;
  logic                [        PbnW-1:0] image_k_q;
  logic                [        PbnW-1:0] image_pbn_q;
  logic                [        PosW-1:0] image_unit_q;
  logic                [     TagIdxW-1:0] image_tag_q;
  logic                                   next_known_q;
  logic                [        PbnW-1:0] next_pbn_q;
  logic                                   image_fail_q;
  logic                                   image_stuck;
  logic                                   named_q;
  logic                [NumFlashTags-1:0] tag_parity_q;
  logic                                   image_advance;
  logic                                   image_cross;
  logic                                   image_end;
  logic                                   image_issue;
  logic                [       AddrW-1:0] region_base;
  logic                [      UnitsW-1:0] region_units;
  // Completions are registered before the checks, as for the records. The
  // tag's parity is taken with them, since the tag may be read again at once.
  // Only the image fields of a completion are read
  // verilator lint_off UNUSEDSIGNAL
  thb_ckpt_image_oob_t                    cpl_image;
  thb_ckpt_image_oob_t                    img_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   img_valid_q;
  logic                                   img_ok_q;
  logic                                   img_parity_q;
  logic                [        PbnW-1:0] cpl_k;
  logic                                   cpl_last;
  logic                                   cpl_good;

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

  assign cpl_image = thb_ckpt_image_oob_t'(cpl_i.oob);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_valid_q <= 1'b0;
    end else begin
      img_valid_q <= image_i && cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (image_i && cpl_valid_i) begin
      img_q        <= cpl_image;
      img_ok_q     <= cpl_i.status == FlashOk;
      img_parity_q <= tag_parity_q[cpl_tag];
    end
  end

  assign cpl_k = img_parity_q == image_k_q[0] ? image_k_q : image_k_q - 1'b1;
  assign cpl_last = cpl_k == image_pbs_q - 1'b1;
  assign cpl_good = img_ok_q && img_q.stream == StreamCkpt &&
      CkptGenW'(img_q.generation) == best_gen_q && img_q.index == cpl_k &&
      (cpl_last ? img_q.next == '1 : img_q.next < pb_count_q);

  // The next unit crosses into a new image PB when the unit count wraps
  assign image_cross = image_i && region_left_q != '0 && image_unit_q == '0 && !named_q;
  assign image_advance = image_i && region_q != RegionW'(NumRegions) && region_left_q == '0;
  assign image_issue = image_i && req_take_i;
  assign image_end = image_i && region_q == RegionW'(NumRegions) && region_left_q == '0 &&
      tag_busy_q == '0 && !img_valid_q;
  // Waiting for the next PB with no read of the current one left to name it
  assign image_stuck = image_cross && !next_known_q && tag_busy_q == '0 && !img_valid_q;

  // region_q points at the next region to load. Its base and size come from
  // the mux in the cycle before that region's first read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q      <= '0;
      region_left_q <= '0;
      image_addr_q  <= '0;
      image_k_q     <= '0;
      image_pbn_q   <= '0;
      image_unit_q  <= '0;
      image_tag_q   <= '0;
      next_known_q  <= 1'b0;
      next_pbn_q    <= '0;
      image_fail_q  <= 1'b0;
      named_q       <= 1'b0;
      tag_parity_q  <= '0;
    end else begin
      if (record_i) begin
        region_q      <= '0;
        region_left_q <= '0;
        image_k_q     <= '1;
        image_unit_q  <= '0;
        next_known_q  <= 1'b1;
        next_pbn_q    <= best_head_q;
        image_fail_q  <= 1'b0;
        named_q       <= 1'b0;
      end else if (image_advance) begin
        region_q      <= region_q + 1'b1;
        region_left_q <= region_units;
        image_addr_q  <= region_base;
      end else if (image_cross && next_known_q) begin
        // Unit 0 of the next image PB, whose PBN is known
        image_k_q    <= image_k_q + 1'b1;
        image_pbn_q  <= next_pbn_q;
        next_known_q <= 1'b0;
        named_q      <= 1'b1;
      end else if (image_issue) begin
        region_left_q <= region_left_q - 1'b1;
        image_addr_q <= image_addr_q + UnitBytes;
        image_unit_q <= image_unit_q + 1'b1;
        image_tag_q <= image_tag_q + 1'b1;
        tag_parity_q[image_tag_q] <= image_k_q[0];
        if (image_unit_q == '1) begin
          named_q <= 1'b0;
        end
      end

      if (image_i && img_valid_q) begin
        if (!cpl_good) begin
          image_fail_q <= 1'b1;
        end else if (!next_known_q && cpl_k == image_k_q && !cpl_last) begin
          next_known_q <= 1'b1;
          next_pbn_q   <= img_q.next;
        end
      end
    end
  end

  // Each image PB is named once, as its first unit is about to be read
  logic image_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_valid_q <= 1'b0;
    end else begin
      image_valid_q <= image_cross && next_known_q;
    end
  end

  assign image_valid_o = image_valid_q;
  assign image_index_o = CkptListW'(image_k_q);
  assign image_pbn_o = image_pbn_q;

  assign image_done_o = image_end || image_stuck ||
      (image_i && image_fail_q && tag_busy_q == '0 && !img_valid_q);
  assign image_fail_o = image_fail_q || image_stuck;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  always_comb begin
    req_valid_o = 1'b0;
    req_op_o    = FlashReadOob;
    req_pua_o   = {anchor_first_q + PbnW'(head_pick), head_unit_q[head_pick]};
    req_addr_o  = image_addr_q;
    req_tag_o   = FlashLocalW'(head_pick);
    if (record_i && heads_q) begin
      req_valid_o = head_any && ckpt_on_q;
    end else if (record_i && walk_q) begin
      req_valid_o = walk_want;
      req_pua_o   = {anchor_first_q + PbnW'(active_q), walk_issue_q[PosW-1:0]};
      req_tag_o   = FlashLocalW'(walk_issue_q[TagIdxW-1:0]);
    end else if (image_i) begin
      req_valid_o = region_left_q != '0 && named_q && !image_fail_q && !tag_busy_q[image_tag_q];
      req_op_o    = FlashReadDram;
      req_pua_o   = {image_pbn_q, image_unit_q};
      req_tag_o   = FlashLocalW'(image_tag_q);
    end
  end

  assign work_o = start_i || size_i || image_advance || (image_cross && next_known_q) || image_valid_q ||
      req_take_i || cpl_valid_i || rec_valid_q || img_valid_q || retire_re || retire_q || choose ||
      heads_done != heads_settled_q ||
      (record_i && walk_finished && !record_done_q) || (record_i && record_done_q) || image_stuck;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(take_requested, req_take_i |-> req_valid_o)
  `THB_ASSERT(tag_free_at_issue, req_take_i |-> !tag_busy_q[req_tag_o[TagIdxW-1:0]])
  `THB_ASSERT(cpl_outstanding, cpl_valid_i |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(retire_in_order, retire_q |-> walk_pos_q != walk_issue_q)
  `THB_ASSERT(image_in_two_pbs,
              image_i && img_valid_q |-> cpl_k == image_k_q || cpl_k + 1'b1 == image_k_q)
  `THB_COVER(head_skips_unreadable, head_cpl && rec_kind == KindUnreadable)
  `THB_COVER(
      suspect_anchor,
      choose && (head_state_q[0] == HeadSuspect || head_state_q[1] == HeadSuspect || head_state_q[2] == HeadSuspect || head_state_q[3] == HeadSuspect))
  `THB_COVER(walk_past_erased, walk_cpl && walk_ended_q)
  `THB_COVER(record_named_late, walk_take_record && best_valid_q)
  `THB_COVER(image_next_pb, image_cross && next_known_q && image_k_q != '1)
  `THB_COVER(image_tags_exhausted, image_i && region_left_q != '0 && tag_busy_q[image_tag_q])

endmodule
