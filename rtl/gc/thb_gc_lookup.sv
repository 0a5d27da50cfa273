// GC validity lookups
//
// Takes one buffered OOB record at a time and sends a background lookup for
// each of its LUs, with up to eight in flight on ids 0 to 7. An LU whose lookup
// still resolves to its own unit and slot of the victim is queued for the
// packer as a conditional relocation, and any other LU is stale and dropped.
// Credits count lookups in flight together with queued relocations, so every
// response finds room in the queue and the response port never stalls.
module thb_gc_lookup
  import thb_pkg::*;
  import thb_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input logic [PbnW-1:0] pbn_i,
    input logic            drop_i,

    // Records from the OOB reads
    input  logic       rec_valid_i,
    output logic       rec_ready_o,
    input  thb_gc_pu_t rec_i,

    // Background lookups through the front end
    output logic            bg_req_valid_o,
    input  logic            bg_req_ready_i,
    output thb_bg_req_t     bg_req_o,
    input  logic            bg_rsp_valid_i,
    output logic            bg_rsp_ready_o,
    input  thb_lookup_rsp_t bg_rsp_i,

    // Relocations to the packer
    output logic          gc_lu_valid_o,
    input  logic          gc_lu_ready_i,
    output thb_reloc_lu_t gc_lu_o,

    output logic lookup_err_o,
    output logic idle_o,
    output logic work_o
);

  `include "thb_assert.svh"

  // Record being looked up, shifted down one LU per lookup
  logic cur_valid_q;
  thb_gc_lu_t [MaxLusPerPu-1:0] cur_lus_q;
  logic [OobCountW-1:0] cur_left_q;
  logic [SlotW-1:0] cur_slot_q;
  logic [UnitW-1:0] cur_unit_q;
  logic cur_last;
  logic issue;
  logic discard;
  logic rec_load;

  // Ids and credits
  logic [GcBgIds-1:0] busy_q;
  logic [GcBgIds-1:0] busy_d;
  logic id_free;
  logic [GcBgIdW-1:0] id_next;
  thb_gc_pending_t pending_q[GcBgIds];
  logic [CreditW-1:0] credit_q;
  logic credit_ok;

  // Request register
  logic bg_req_valid_q;
  logic [GcBgIdW-1:0] bg_req_id_q;
  logic [LpnW-1:0] bg_req_lpn_q;

  // Responses, registered before the check
  logic rsp_take;
  logic rsp_valid_q;
  logic [GcBgIdW-1:0] rsp_id_q;
  thb_rsp_status_e rsp_status_q;
  logic [SlotW-1:0] rsp_slot_q;
  logic [PuaW-1:0] rsp_pua_q;
  logic rsp_done;
  logic [GcBgIdW-1:0] rsp_id;
  thb_gc_pending_t rsp_pending;
  logic rsp_match;
  logic stale;
  logic push_ready;
  logic pop;
  thb_reloc_lu_t reloc;
  logic [$clog2(OutDepth+1)-1:0] queue_level;

  // ---------------------------------------------------------------------------
  // Lookup issue
  // ---------------------------------------------------------------------------
  always_comb begin
    id_free = 1'b0;
    id_next = '0;
    for (int id = GcBgIds - 1; id >= 0; id--) begin
      if (!busy_q[id]) begin
        id_free = 1'b1;
        id_next = GcBgIdW'(id);
      end
    end
  end

  assign credit_ok = (credit_q < CreditW'(OutDepth));
  assign issue = ready_i && cur_valid_q && !drop_i && id_free && credit_ok &&
      (!bg_req_valid_q || bg_req_ready_i);
  assign discard = cur_valid_q && drop_i;
  assign cur_last = (cur_left_q == OobCountW'(1));
  assign rec_ready_o = !cur_valid_q || (cur_last && issue) || discard;
  assign rec_load = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_left_q  <= '0;
      cur_slot_q  <= '0;
      cur_unit_q  <= '0;
    end else if (rec_load) begin
      cur_valid_q <= 1'b1;
      cur_left_q  <= rec_i.record.count;
      cur_slot_q  <= '0;
      cur_unit_q  <= rec_i.unit;
    end else if (discard) begin
      cur_valid_q <= 1'b0;
    end else if (issue) begin
      cur_valid_q <= !cur_last;
      cur_left_q  <= cur_left_q - 1'b1;
      cur_slot_q  <= cur_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_load) begin
      cur_lus_q <= rec_i.record.lus;
    end else if (issue) begin
      for (int slot = 0; slot + 1 < MaxLusPerPu; slot++) begin
        cur_lus_q[slot] <= cur_lus_q[slot+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_req_valid_q <= 1'b0;
      bg_req_id_q    <= '0;
      bg_req_lpn_q   <= '0;
    end else if (issue) begin
      bg_req_valid_q <= 1'b1;
      bg_req_id_q    <= id_next;
      bg_req_lpn_q   <= cur_lus_q[0].lpn;
    end else if (bg_req_ready_i) begin
      bg_req_valid_q <= 1'b0;
    end
  end

  assign bg_req_valid_o = bg_req_valid_q;
  assign bg_req_o.id = TagW'(bg_req_id_q);
  assign bg_req_o.lpn = bg_req_lpn_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      pending_q[id_next] <= '{
          lpn: cur_lus_q[0].lpn,
          size: cur_lus_q[0].size,
          unit: cur_unit_q,
          slot: cur_slot_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign bg_rsp_ready_o = ready_i;
  assign rsp_take = bg_rsp_valid_i && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_id_q     <= bg_rsp_i.id[GcBgIdW-1:0];
      rsp_status_q <= bg_rsp_i.status;
      rsp_slot_q   <= bg_rsp_i.slot;
      rsp_pua_q    <= bg_rsp_i.pua;
    end
  end

  assign rsp_done = rsp_valid_q;
  assign rsp_id = rsp_id_q;
  assign rsp_pending = pending_q[rsp_id];

  // Valid only where the LU still sits at the unit and slot it was read from
  assign rsp_match = (rsp_status_q == RspOk) && (rsp_pua_q == {pbn_i, rsp_pending.unit}) &&
      (rsp_slot_q == rsp_pending.slot);
  assign stale = rsp_done && !rsp_match;

  // A failed lookup leaves the LU's location unknown, so the victim is given up
  assign lookup_err_o = rsp_done && !(rsp_status_q inside {RspOk, RspUnmapped});

  always_comb begin
    reloc          = '0;
    reloc.lpn      = rsp_pending.lpn;
    reloc.size     = rsp_pending.size;
    reloc.src_pua  = {pbn_i, rsp_pending.unit};
    reloc.src_slot = rsp_pending.slot;
  end

  thb_fifo #(
      .T    (thb_reloc_lu_t),
      .Depth(OutDepth)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(rsp_done && rsp_match),
      .push_ready_o(push_ready),
      .push_i      (reloc),
      .pop_valid_o (gc_lu_valid_o),
      .pop_ready_i (gc_lu_ready_i),
      .pop_o       (gc_lu_o),
      .level_o     (queue_level)
  );

  assign pop = gc_lu_valid_o && gc_lu_ready_i;

  // ---------------------------------------------------------------------------
  // Ids and credits
  // ---------------------------------------------------------------------------
  // An id is free again as soon as its response is taken. A lookup issued on it
  // in the next cycle writes pending_q at the end of the cycle in which the
  // check still reads the old entry.
  always_comb begin
    busy_d = busy_q;
    if (rsp_take) begin
      busy_d[bg_rsp_i.id[GcBgIdW-1:0]] = 1'b0;
    end
    if (issue) begin
      busy_d[id_next] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      credit_q <= '0;
    end else begin
      busy_q   <= busy_d;
      credit_q <= credit_q + CreditW'(issue) - CreditW'(stale) - CreditW'(pop);
    end
  end

  assign idle_o = !cur_valid_q && (busy_q == '0) && !rsp_valid_q && !gc_lu_valid_o;

  assign work_o = rec_load || issue || discard || (bg_req_valid_q && bg_req_ready_i) ||
      bg_rsp_valid_i || rsp_valid_q || pop;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(bg_req_ready_known, bg_req_ready_i)
  `THB_ASSERT_KNOWN(bg_rsp_valid_known, bg_rsp_valid_i)
  `THB_ASSERT_KNOWN(gc_lu_ready_known, gc_lu_ready_i)
  `THB_ASSERT_HANDSHAKE(bg_req_stable, bg_req_valid_o, bg_req_ready_i, bg_req_o)
  `THB_ASSERT(bg_req_gc_id, bg_req_valid_o |-> bg_req_o.id < TagW'(GcBgIds))
  `THB_ASSERT(bg_rsp_gc_id, rsp_take |-> bg_rsp_i.id < TagW'(GcBgIds))
  `THB_ASSERT(bg_rsp_class, rsp_take |-> bg_rsp_i.cls == LookupBg)
  `THB_ASSERT(bg_rsp_busy_id, rsp_take |-> busy_q[bg_rsp_i.id[GcBgIdW-1:0]])
  `THB_ASSERT(bg_rsp_one_per_id, rsp_take && rsp_valid_q |-> bg_rsp_i.id[GcBgIdW-1:0] != rsp_id_q)
  `THB_ASSERT(record_count, rec_load |-> rec_i.record.count inside {[1 : MaxLusPerPu]})
  `THB_ASSERT(queue_has_room, rsp_done && rsp_match |-> push_ready)
  `THB_ASSERT(credits_cover, 32'(credit_q) == 32'($countones(busy_q)
              ) + 32'(queue_level) + 32'(rsp_valid_q))
  `THB_ASSERT(credit_in_range, 32'(credit_q) <= OutDepth)

endmodule
