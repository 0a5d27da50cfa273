// One write stream of the packer
//
// LUs are sorted into the open batch, which is handed whole to a free bank
// when it closes. Each bank then goes through three steps in close order: the
// packing rule assigns every LU its PU, slot and offset, the PUs are programmed
// through the stream's open PB, and once all of them completed the batch is
// sent out in LB groups and the bank is free again. Completions turn into block
// table operations on the way. A stop from the checkpoint holds the command
// port and the next LB group, and everything else goes on.
module thb_packer_stream
  import thb_pkg::*;
  import thb_packer_pkg::*;
#(
    parameter int unsigned Banks    = 1,
    parameter int unsigned BankBase = 0,
    parameter thb_stream_e Stream   = StreamHost,
    parameter int unsigned PayloadW = TagW,
    // Scrub: no replacements, and PUs that fail or find no PB are dropped
    parameter bit          Drop     = 1'b0,

    localparam int unsigned RegionW = $clog2(Banks + 1),
    localparam int unsigned PayAddrW = $clog2((Banks + 1) * BatchLus),
    localparam int unsigned PuAddrW = $clog2(Banks * BatchLus),
    localparam int unsigned Tags = Banks * Window
) (
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,
    input logic test_en_i,

    // LUs in
    input  logic                 lu_valid_i,
    output logic                 lu_ready_o,
    input  logic [     LpnW-1:0] lu_lpn_i,
    input  logic [CompSizeW-1:0] lu_size_i,
    input  logic                 lu_lb_last_i,
    input  logic [ PayloadW-1:0] lu_payload_i,

    // Close requests (flush, timeout, checkpoint) and sorter state
    input  logic close_req_i,
    output logic close_o,
    output logic insert_o,
    output logic nonempty_o,
    output logic pending_o,

    // Hold a PB and a spare even with no LU; an LU whose program has not
    // completed is held
    input  logic       arm_i,
    output logic       room_o,
    output logic [1:0] pbs_o,
    output logic       low_o,
    output logic       wait_o,

    // A batch with a program left to complete, no LU held at all, and the
    // units left in the PBs held
    output logic                bank_wait_o,
    output logic                drained_o,
    output logic [GcUnitsW-1:0] units_o,

    // Checkpoint: stop_i holds programs and new groups, park_i says that the
    // update port takes no first beat, and quiet_o that no block-table
    // operation is waiting or due
    input  logic             stop_i,
    input  logic             park_i,
    output logic             quiet_o,
    output thb_packer_view_t view_o,

    // Format or recovery runs
    input logic clear_i,

    // Block table
    output logic          pb_req_valid_o,
    output logic          pb_req_repl_o,
    input  logic          pb_req_ready_i,
    input  logic          pb_gnt_valid_i,
    input  thb_pb_grant_t pb_gnt_i,
    output logic          blk_valid_o,
    input  logic          blk_ready_i,
    output thb_blk_op_t   blk_o,

    // Programs and completions
    output logic             cmd_valid_o,
    input  logic             cmd_ready_i,
    output thb_packer_prog_t cmd_o,
    input  logic             cpl_valid_i,
    input  logic             cpl_ready_i,
    output logic             cpl_ready_o,
    input  thb_packer_cpl_t  cpl_i,

    // LB groups
    output logic        upd_valid_o,
    input  logic        upd_ready_i,
    output thb_upd_lu_t upd_o,

    output logic idle_o,
    output logic rest_o,
    output logic busy_o
);

  `include "thb_assert.svh"

  localparam logic [BatchCountW-1:0] FullCount = BatchCountW'(BatchLus);
  localparam int unsigned BlkDepth = 4;
  localparam int unsigned BlkLevelW = $clog2(BlkDepth + 1);

  // Sorter
  thb_packer_key_t                     sort_keys        [BatchLus];
  logic              [BatchCountW-1:0] sort_count;
  logic              [  BatchIdxW-1:0] insert_idx;
  logic                                sort_ready;
  logic                                sort_holding;
  logic                                close_fire;
  logic              [    RegionW-1:0] sort_region_q;

  // Banks
  thb_packer_key_t                     bank_keys_q      [   Banks] [BatchLus];
  thb_packer_place_t                   place_q          [   Banks] [BatchLus];
  thb_packer_pu_t                      pus_q            [   Banks] [BatchLus];
  logic              [      Banks-1:0] bank_busy_q;
  logic              [      Banks-1:0] assign_done_q;
  logic              [BatchCountW-1:0] bank_count_q     [   Banks];
  logic              [    RegionW-1:0] bank_region_q    [   Banks];
  logic              [BatchCountW-1:0] assigned_q       [   Banks];
  logic              [BatchCountW-1:0] ok_q             [   Banks];
  logic              [      BankW-1:0] close_bank_q;
  logic              [      BankW-1:0] assign_bank_q;
  logic              [      BankW-1:0] out_bank_q;
  logic                                close_bank_free;
  logic                                close_bank_piped;
  logic                                walk_busy;
  logic              [BatchCountW-1:0] walk_count;
  logic                                out_bank_busy;
  logic              [BatchCountW-1:0] out_ok;
  logic              [BatchCountW-1:0] out_assigned;

  // Packing walk
  logic              [  BatchIdxW-1:0] walk_pos;
  logic              [  BatchIdxW-1:0] walk_next;
  logic                                walk_active;
  logic                                write_valid_q;
  logic                                write_end_q;
  logic              [BatchCountW-1:0] write_assigned_q;
  logic              [  BatchIdxW-1:0] write_pos_q;
  logic              [  BatchIdxW-1:0] write_pos_b;
  logic                                write_b_valid_q;
  thb_packer_place_t                   write_place_q;
  thb_packer_place_t                   write_place_b_q;
  logic              [   BatchLus-1:0] write_pu_a_q;
  logic              [   BatchLus-1:0] write_pu_b_q;
  logic                                write_new_a_q;
  logic              [  OobCountW-1:0] write_count_a_q;

  // Payload RAMs, one read port for issue and one for output
  logic                                payload_we;
  logic              [   PayAddrW-1:0] payload_waddr;
  logic                                issue_re;
  logic              [   PayAddrW-1:0] issue_raddr;
  logic              [   PayloadW-1:0] issue_rdata;
  logic                                out_re;
  logic              [   PayAddrW-1:0] out_raddr;
  logic              [   PayloadW-1:0] out_rdata;

  // Issue, PB and output
  logic                                pb_ok;
  logic              [       PuaW-1:0] pb_pua;
  logic              [    SerialW-1:0] pb_serial;
  logic                                pb_take;
  logic                                pua_we;
  logic              [    PuAddrW-1:0] pua_waddr;
  logic              [    PuAddrW-1:0] pua_raddr;
  logic              [       PuaW-1:0] pua_rdata;
  logic              [      BankW-1:0] pua_bank;
  logic              [  BatchIdxW-1:0] pua_pu;
  logic                                cpl_take;
  logic              [       PbnW-1:0] cpl_pbn;
  logic              [  OobCountW-1:0] cpl_count;
  logic              [      BankW-1:0] cpl_bank;
  logic                                cpl_ok;
  logic              [       Tags-1:0] flight;
  logic              [       PbnW-1:0] flight_pbn       [    Tags];
  logic                                new_bad;
  logic                                close_valid;
  logic                                close_take;
  logic              [       PbnW-1:0] close_pbn;
  logic                                pb_empty;
  logic                                pb_retired;
  logic                                out_ready_q;
  logic                                out_done;
  logic                                issue_busy;
  logic                                out_busy;
  logic                                work;
  logic                                pb_held;
  logic                                close_due;
  logic                                out_beat;
  logic              [      BankW-1:0] send_bank;
  logic              [  BatchIdxW-1:0] send_pu;
  logic              [      SlotW-1:0] send_slot;
  logic              [      Banks-1:0] pipe_banks;
  logic              [      Banks-1:0] stamped_q;
  logic              [      Banks-1:0] bank_wait;
  logic                                cmd_take;

  // Dropped PUs per bank
  logic              [   BatchLus-1:0] dropped_q        [   Banks];
  logic                                drop;
  logic              [      BankW-1:0] drop_bank;
  logic              [  BatchIdxW-1:0] drop_pu;
  logic              [  BatchIdxW-1:0] cpl_pu;
  logic                                cpl_drop;
  logic                                pb_none;
  logic                                out_skip;
  logic              [      BankW-1:0] cmd_bank;

  // Block operations
  logic                                blk_push;
  thb_blk_op_t                         blk_in;
  logic              [  BlkLevelW-1:0] blk_level;
  logic                                blk_space;
  logic                                blk_push_ready;

  // Bank of an array index; with one bank every index is 0
  function automatic logic [BankW-1:0] bank_at(logic [BankW-1:0] bank);
    return (Banks > 1) ? bank : '0;
  endfunction

  function automatic logic [BankW-1:0] next_bank(logic [BankW-1:0] bank);
    return (32'(bank) == Banks - 1) ? '0 : bank + 1'b1;
  endfunction

  // Sorter
  thb_packer_sort u_sort (
      .clk_i,
      .clk_free_i,
      .rst_ni,
      .in_valid_i  (lu_valid_i),
      .in_ready_o  (sort_ready),
      .in_lpn_i    (lu_lpn_i),
      .in_size_i   (lu_size_i),
      .in_lb_last_i(lu_lb_last_i),
      .insert_o    (insert_o),
      .insert_idx_o(insert_idx),
      .holding_o   (sort_holding),
      .close_i     (close_fire),
      .keys_o      (sort_keys),
      .count_o     (sort_count)
  );

  assign lu_ready_o = sort_ready;
  assign nonempty_o = (sort_count != '0);
  assign pending_o = nonempty_o || sort_holding;

  // A bank is freed when its last LU is read, but a batch closed into it must
  // wait until that LU has left the output pipeline. Its first programs would
  // otherwise overwrite the stamps of the PUs the pipeline still names, and the
  // snapshot would start past every unit of the other bank.
  assign close_bank_piped = pipe_banks[bank_at(close_bank_q)];
  assign close_bank_free = !bank_busy_q[bank_at(close_bank_q)] && !close_bank_piped;
  assign close_fire = nonempty_o && close_bank_free && ((sort_count == FullCount) || close_req_i);
  assign close_o = close_fire;

  // Payload copies, written at insert
  assign payload_we = insert_o;
  always_comb begin
    logic [RegionW+BatchIdxW-1:0] wide;
    wide          = {sort_region_q, insert_idx};
    payload_waddr = PayAddrW'(wide);
  end

  logic [PayloadW-1:0] payload_q;
  always_ff @(posedge clk_free_i) begin
    if (lu_valid_i && lu_ready_o) begin
      payload_q <= lu_payload_i;
    end
  end

  thb_ram_1r1w #(
      .Depth(2 ** PayAddrW),
      .Width(PayloadW)
  ) u_issue_payload (
      .clk_i,
      .re_i   (issue_re),
      .raddr_i(issue_raddr),
      .rdata_o(issue_rdata),
      .we_i   (payload_we),
      .waddr_i(payload_waddr),
      .wdata_i(payload_q)
  );

  thb_ram_1r1w #(
      .Depth(2 ** PayAddrW),
      .Width(PayloadW)
  ) u_out_payload (
      .clk_i,
      .re_i   (out_re),
      .raddr_i(out_raddr),
      .rdata_o(out_rdata),
      .we_i   (payload_we),
      .waddr_i(payload_waddr),
      .wdata_i(payload_q)
  );

  // Bank state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q   <= '0;
      assign_done_q <= '0;
      close_bank_q  <= '0;
      assign_bank_q <= '0;
      out_bank_q    <= '0;
      sort_region_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        bank_count_q[b]  <= '0;
        bank_region_q[b] <= '0;
        assigned_q[b]    <= '0;
      end
    end else begin
      // Close into a free bank
      if (close_fire) begin
        bank_busy_q[bank_at(close_bank_q)] <= 1'b1;
        assign_done_q[bank_at(close_bank_q)] <= 1'b0;
        bank_count_q[bank_at(close_bank_q)] <= sort_count;
        bank_region_q[bank_at(close_bank_q)] <= sort_region_q;
        assigned_q[bank_at(close_bank_q)] <= '0;
        close_bank_q <= next_bank(close_bank_q);
        sort_region_q <= (32'(sort_region_q) == Banks) ? '0 : sort_region_q + 1'b1;
      end

      // Packing walk, write stage: PUs before the open one are final
      if (write_valid_q) begin
        assigned_q[bank_at(assign_bank_q)] <= write_assigned_q;
        if (write_end_q) begin
          assign_done_q[bank_at(assign_bank_q)] <= 1'b1;
          assign_bank_q                         <= next_bank(assign_bank_q);
        end
      end

      // Batch sent
      if (out_done) begin
        bank_busy_q[bank_at(out_bank_q)] <= 1'b0;
        out_bank_q                       <= next_bank(out_bank_q);
      end
    end
  end

  // Completed programs, counted on the free clock with the completions. A
  // dropped PU counts as completed and is marked for the output.
  assign cpl_drop = Drop && cpl_take && !cpl_ok;

  for (genvar b = 0; b < Banks; b++) begin : g_done
    logic cpl_here;
    logic drop_here;
    assign cpl_here  = cpl_take && (cpl_ok || Drop) && (32'(bank_at(cpl_bank)) == b);
    assign drop_here = drop && (32'(bank_at(drop_bank)) == b);

    always_ff @(posedge clk_free_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ok_q[b]      <= '0;
        dropped_q[b] <= '0;
      end else if (close_fire && (32'(bank_at(close_bank_q)) == b)) begin
        ok_q[b]      <= '0;
        dropped_q[b] <= '0;
      end else begin
        ok_q[b] <= ok_q[b] + BatchCountW'(cpl_here) + BatchCountW'(drop_here);
        if (cpl_here && cpl_drop) dropped_q[b][cpl_pu] <= 1'b1;
        if (drop_here) dropped_q[b][drop_pu] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_fire) begin
      bank_keys_q[bank_at(close_bank_q)] <= sort_keys;
    end
  end

  // Packing walk
  assign walk_busy  = bank_busy_q[bank_at(assign_bank_q)] && !assign_done_q[bank_at(assign_bank_q)];
  assign walk_count = bank_count_q[bank_at(assign_bank_q)];

  thb_packer_walk #(
      .Stream(Stream)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .busy_i          (walk_busy),
      .count_i         (walk_count),
      .pos_o           (walk_pos),
      .next_o          (walk_next),
      .key_a_i         (bank_keys_q[bank_at(assign_bank_q)][walk_pos]),
      .key_b_i         (bank_keys_q[bank_at(assign_bank_q)][walk_next]),
      .write_valid_o   (write_valid_q),
      .write_end_o     (write_end_q),
      .write_assigned_o(write_assigned_q),
      .write_pos_o     (write_pos_q),
      .write_b_valid_o (write_b_valid_q),
      .write_place_o   (write_place_q),
      .write_place_b_o (write_place_b_q),
      .write_pu_a_o    (write_pu_a_q),
      .write_pu_b_o    (write_pu_b_q),
      .write_new_a_o   (write_new_a_q),
      .write_count_a_o (write_count_a_q),
      .busy_o          (walk_active)
  );

  // Placement and PU tables, written from the walk's write stage
  assign write_pos_b = write_pos_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (write_valid_q) begin
      place_q[bank_at(assign_bank_q)][write_pos_q] <= write_place_q;
      if (write_b_valid_q) begin
        place_q[bank_at(assign_bank_q)][write_pos_b] <= write_place_b_q;
      end
      for (int j = 0; j < BatchLus; j++) begin
        if (write_pu_b_q[j]) begin
          pus_q[bank_at(assign_bank_q)][j].first <= write_pos_b;
          pus_q[bank_at(assign_bank_q)][j].count <= OobCountW'(1);
        end else if (write_pu_a_q[j]) begin
          if (write_new_a_q) begin
            pus_q[bank_at(assign_bank_q)][j].first <= write_pos_q;
          end
          pus_q[bank_at(assign_bank_q)][j].count <= write_count_a_q;
        end
      end
    end
  end

  // PU table of programmed locations, written at issue and read by the output
  // The bank is the top address bit, dropped by the cast when there is one bank
  assign pua_waddr = PuAddrW'({pua_bank, pua_pu});

  thb_ram_1r1w #(
      .Depth(Banks * BatchLus),
      .Width(PuaW)
  ) u_pua (
      .clk_i,
      .re_i   (out_re),
      .raddr_i(pua_raddr),
      .rdata_o(pua_rdata),
      .we_i   (pua_we),
      .waddr_i(pua_waddr),
      .wdata_i(pb_pua)
  );

  // Program issue
  thb_packer_issue #(
      .Banks   (Banks),
      .BankBase(BankBase),
      .Stream  (Stream),
      .PayloadW(PayloadW),
      .Drop    (Drop)
  ) u_issue (
      .clk_i,
      .clk_free_i,
      .rst_ni,
      .test_en_i,
      .close_i      (close_fire),
      .close_bank_i (close_bank_q),
      .bank_busy_i  (bank_busy_q),
      .assign_done_i(assign_done_q),
      .assigned_i   (assigned_q),
      .region_i     (bank_region_q),
      .keys_i       (bank_keys_q),
      .place_i      (place_q),
      .pus_i        (pus_q),
      .re_o         (issue_re),
      .raddr_o      (issue_raddr),
      .rdata_i      (issue_rdata),
      .pb_ok_i      (pb_ok),
      .pb_none_i    (pb_none),
      .pb_pua_i     (pb_pua),
      .pb_serial_i  (pb_serial),
      .pb_take_o    (pb_take),
      .pua_we_o     (pua_we),
      .pua_bank_o   (pua_bank),
      .pua_pu_o     (pua_pu),
      .cmd_valid_o,
      .cmd_ready_i,
      .cmd_o,
      .stop_i,
      .cpl_valid_i,
      .cpl_i,
      .cpl_take_i   (cpl_take),
      .cpl_pbn_o    (cpl_pbn),
      .cpl_count_o  (cpl_count),
      .cpl_bank_o   (cpl_bank),
      .cpl_pu_o     (cpl_pu),
      .drop_o       (drop),
      .drop_bank_o  (drop_bank),
      .drop_pu_o    (drop_pu),
      .flight_o     (flight),
      .flight_pbn_o (flight_pbn),
      .busy_o       (issue_busy)
  );

  // Open PB
  assign work = nonempty_o || (bank_busy_q != '0) || arm_i;

  thb_packer_pb #(
      .Tags   (Tags),
      .Replace(!Drop)
  ) u_pb (
      .clk_i        (clk_free_i),
      .rst_ni,
      .work_i       (work),
      .clear_i,
      .req_valid_o  (pb_req_valid_o),
      .req_repl_o   (pb_req_repl_o),
      .req_ready_i  (pb_req_ready_i),
      .gnt_valid_i  (pb_gnt_valid_i),
      .gnt_i        (pb_gnt_i),
      .ok_o         (pb_ok),
      .pua_o        (pb_pua),
      .serial_o     (pb_serial),
      .take_i       (pb_take),
      .fail_i       (cpl_take && !cpl_ok),
      .fail_pbn_i   (cpl_pbn),
      .new_bad_o    (new_bad),
      .flight_i     (flight),
      .flight_pbn_i (flight_pbn),
      .close_valid_o(close_valid),
      .close_take_i (close_take),
      .close_pbn_o  (close_pbn),
      .held_o       (pb_held),
      .spare_o      (room_o),
      .low_o        (low_o),
      .close_due_o  (close_due),
      .retired_o    (pb_retired),
      .none_o       (pb_none),
      .units_o      (units_o),
      .empty_o      (pb_empty)
  );

  assign pbs_o       = 2'(pb_held) + 2'(room_o);

  // Block operations: a BlkClose goes ahead of a completion. Completions, the
  // FIFO and the PB logic run on the free clock, so that none of them wakes
  // the engine.
  assign blk_space   = (blk_level != BlkLevelW'(BlkDepth));
  assign close_take  = close_valid && blk_space;
  assign cpl_ok      = (cpl_i.status == FlashOk);
  assign cpl_take    = cpl_valid_i && cpl_ready_i;
  assign cpl_ready_o = blk_space && !close_take;

  always_comb begin
    blk_push     = 1'b0;
    blk_in       = '0;
    blk_in.count = PbLuCountW'(cpl_count);
    blk_in.pbn   = cpl_pbn;
    if (close_take) begin
      blk_push     = 1'b1;
      blk_in.op    = BlkClose;
      blk_in.pbn   = close_pbn;
      blk_in.count = '0;
    end else if (cpl_take && cpl_ok) begin
      blk_push  = 1'b1;
      blk_in.op = BlkProgrammed;
    end else if (cpl_take && new_bad) begin
      blk_push     = 1'b1;
      blk_in.op    = BlkBad;
      blk_in.count = '0;
    end
  end

  thb_fifo #(
      .T    (thb_blk_op_t),
      .Depth(BlkDepth)
  ) u_blk_fifo (
      .clk_i       (clk_free_i),
      .rst_ni,
      .push_valid_i(blk_push),
      .push_ready_o(blk_push_ready),
      .push_i      (blk_in),
      .pop_valid_o (blk_valid_o),
      .pop_ready_i (blk_ready_i),
      .pop_o       (blk_o),
      .level_o     (blk_level)
  );

  // Group output of the oldest batch
  assign out_bank_busy = bank_busy_q[bank_at(out_bank_q)] && assign_done_q[bank_at(out_bank_q)];
  assign out_ok        = ok_q[bank_at(out_bank_q)];
  assign out_assigned  = assigned_q[bank_at(out_bank_q)];

  // A batch whose programs all completed is flagged from a register, which keeps
  // the bank selects off the enable. The flag drops as the last LU is read.
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_ready_q <= 1'b0;
    end else begin
      out_ready_q <= !out_done && out_bank_busy && (out_ok == out_assigned);
    end
  end

  thb_packer_out #(
      .Banks   (Banks),
      .Stream  (Stream),
      .PayloadW(PayloadW),
      .Drop    (Drop)
  ) u_out (
      .clk_i,
      .rst_ni,
      .bank_i      (out_bank_q),
      .ready_i     (out_ready_q),
      .count_i     (bank_count_q[bank_at(out_bank_q)]),
      .region_i    (bank_region_q[bank_at(out_bank_q)]),
      .keys_i      (bank_keys_q),
      .place_i     (place_q),
      .dropped_i   (dropped_q),
      .done_o      (out_done),
      .re_o        (out_re),
      .raddr_o     (out_raddr),
      .rdata_i     (out_rdata),
      .pua_raddr_o (pua_raddr),
      .pua_rdata_i (pua_rdata),
      .upd_valid_o,
      .upd_ready_i,
      .upd_o,
      .stop_i,
      .park_i,
      .beat_o      (out_beat),
      .next_bank_o (send_bank),
      .next_pu_o   (send_pu),
      .next_slot_o (send_slot),
      .pipe_banks_o(pipe_banks),
      .skip_o      (out_skip),
      .busy_o      (out_busy)
  );

  // Banks whose batch has had a program taken by the command port, on the free
  // clock with the port
  assign cmd_take = cmd_valid_o && cmd_ready_i;
  assign cmd_bank = BankW'(32'(cmd_o.tag >> WindowW) - BankBase);

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q <= '0;
    end else begin
      if (close_fire) begin
        stamped_q[bank_at(close_bank_q)] <= 1'b0;
      end
      if (cmd_take) begin
        stamped_q[bank_at(cmd_bank)] <= 1'b1;
      end
    end
  end

  // A bank counts until its batch has left on the update port, not only until
  // its programs completed. A scrub copy read from a GC victim must be decided
  // by the update engine before the erase, or a host group that later programs
  // the same LU into the same unit of that PB could commit first and make the
  // stale copy match.
  for (genvar b = 0; b < Banks; b++) begin : g_wait
    assign bank_wait[b] = bank_busy_q[b] || pipe_banks[b];
  end

  assign wait_o      = pending_o || (bank_wait != '0);
  assign bank_wait_o = bank_wait != '0;
  assign drained_o   = !pending_o && (bank_wait == '0);

  // Snapshot view. A beat in the output pipeline belongs to a batch whose
  // programs all completed, and its bank may already be free. Otherwise the
  // oldest busy bank is the only one that can have a program out, because the
  // banks issue in close order.
  always_comb begin
    view_o = '0;
    view_o.issued = out_beat ||
        (bank_busy_q[bank_at(out_bank_q)] && stamped_q[bank_at(out_bank_q)]);
    view_o.bank = GlobalBankW'(BankBase + 32'(bank_at(send_bank)));
    view_o.pu = send_pu;
    view_o.slot = send_slot;
    view_o.held = cmd_valid_o || pb_held;
    view_o.serial = cmd_valid_o ? cmd_o.oob.open_serial : pb_serial;
  end

  // A batch whose programs have all completed but whose output has not yet
  // read past its dropped LUs would still move the snapshot
  assign quiet_o = !blk_valid_o && !close_due && !out_skip &&
      !(Drop && out_bank_busy && (out_ok == out_assigned) && !out_ready_q && !out_done);

  assign idle_o = !nonempty_o && !sort_holding && (bank_busy_q == '0) && pb_empty && !blk_valid_o &&
                  !cmd_valid_o && !upd_valid_o;

  // Idle but for a PB request, which may wait at the reserve for good
  assign rest_o = !nonempty_o && !sort_holding && (bank_busy_q == '0) && !pb_retired && !blk_valid_o &&
                  !cmd_valid_o && !upd_valid_o;
  assign busy_o = insert_o || close_fire || walk_active || issue_busy || out_busy;

  // Assertions
  `THB_ASSERT_PAST_CLK(blk_handshake, blk_valid_o && !blk_ready_i |=> blk_valid_o && $stable(blk_o),
                       clk_free_i, rst_ni)
  `THB_ASSERT_CLK(blk_no_overflow, blk_push |-> blk_space && blk_push_ready, clk_free_i, rst_ni)
  `THB_ASSERT(batch_bound, close_fire |-> sort_count <= FullCount)
  `THB_ASSERT_CLK(cpl_in_batch, cpl_valid_i |-> bank_busy_q[bank_at(cpl_bank)], clk_free_i, rst_ni)
  `THB_ASSERT_CLK(drop_only_here, (drop || cpl_drop) |-> Drop, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(ok_bound, cpl_take && cpl_ok |-> ok_q[bank_at(cpl_bank)] < FullCount, clk_free_i,
                  rst_ni)
  `THB_ASSERT_CLK(stamp_in_batch, cmd_take |-> bank_busy_q[bank_at(cmd_bank)], clk_free_i, rst_ni)
  `THB_ASSERT_CLK(no_stamp_under_beat, cmd_take |-> !pipe_banks[bank_at(cmd_bank)], clk_free_i,
                  rst_ni)
  `THB_ASSERT_CLK(no_close_on_stamp, cmd_take && close_fire |-> cmd_bank != close_bank_q,
                  clk_free_i, rst_ni)

endmodule
