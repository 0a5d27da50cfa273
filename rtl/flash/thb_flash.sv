// Flash command unit
//
// Four clients share the top's flash ports. A round-robin grant takes one
// client command per cycle into a two-entry queue, replaces the ID's upper bits
// with the client number and marks the ID outstanding. Completions pass a skid
// register, whose head is checked against the outstanding bitmap and is either
// dropped and counted or offered to its client.
module thb_flash
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Clients
    input  logic           [NumFlashClients-1:0] cmd_valid_i,
    output logic           [NumFlashClients-1:0] cmd_ready_o,
    input  thb_flash_cmd_t [NumFlashClients-1:0] cmd_i,
    output logic           [NumFlashClients-1:0] cpl_valid_o,
    input  logic           [NumFlashClients-1:0] cpl_ready_i,
    output thb_flash_cpl_t                       cpl_o,

    // Channel sequencers
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueLevelW = $clog2(QueueDepth + 1);
  localparam int unsigned NumIds = 2 ** FlashCmdIdW;

  logic                              clk_gated;
  logic                              clk_en;
  logic                              clk_en_q;
  logic                              ready_q;

  // Command side
  logic           [FlashClientW-1:0] grant_q;
  logic           [FlashClientW-1:0] grant_next;
  logic                              grant_move;
  logic                              queue_room;
  logic                              queue_ready;
  logic                              queue_push;
  logic                              queue_pop;
  logic           [ QueueLevelW-1:0] queue_level;
  thb_flash_cmd_t                    queue_in;
  logic                              cmd_accept;

  // Completion side
  logic                              cpl_in_ready;
  logic                              head_valid;
  thb_flash_cpl_t                    head;
  logic                              head_known;
  logic                              head_take;
  logic                              head_drop;
  logic                              head_pop;
  logic           [FlashClientW-1:0] head_client;

  // Outstanding IDs
  logic           [      NumIds-1:0] outstanding_q;
  logic           [      NumIds-1:0] outstanding_d;
  logic                              unknown_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // A command or completion that waits on the other side's ready holds with
  // the clock off; the gate opens on the cycle the ready arrives.
  assign clk_en = !ready_q || ((cmd_valid_i != '0) && queue_room && grant_move) ||
      (queue_level != '0 && flash_cmd_ready_i) || (flash_cpl_valid_i && cpl_in_ready) ||
      (head_valid && (!head_known || cpl_ready_i[head_client])) || unknown_q;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // Registered for the activity counter, to keep the ports off the enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // Ports open on the first clock after reset
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Client arbitration and command queue
  // ---------------------------------------------------------------------------
  // The queue is taken as full without looking at the port's ready, to keep
  // flash_cmd_ready_i off the clients' ready. One entry in flight still moves
  // one command per cycle.
  assign queue_room = ready_q && (queue_level != QueueLevelW'(QueueDepth));

  // The grant is a register, so a client's ready never depends on its valid.
  // It moves round-robin to the next client with a command after each
  // acceptance, and whenever the granted client has none.
  always_comb begin
    grant_next = grant_q;
    for (int step = NumFlashClients; step >= 1; step--) begin
      if (cmd_valid_i[FlashClientW'(grant_q+FlashClientW'(step))]) begin
        grant_next = FlashClientW'(grant_q + FlashClientW'(step));
      end
    end
  end

  assign grant_move = queue_push || !cmd_valid_i[grant_q];

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else if (grant_move) begin
      grant_q <= grant_next;
    end
  end

  always_comb begin
    cmd_ready_o = '0;
    cmd_ready_o[grant_q] = queue_room;
  end

  assign cmd_accept = cmd_valid_i[grant_q] && queue_room;
  assign queue_push = cmd_accept;

  always_comb begin
    queue_in = cmd_i[grant_q];
    queue_in.id = {grant_q, cmd_i[grant_q].id[FlashLocalW-1:0]};
  end

  thb_fifo #(
      .T    (thb_flash_cmd_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_gated),
      .rst_ni,
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_i      (queue_in),
      .pop_valid_o (flash_cmd_valid_o),
      .pop_ready_i (flash_cmd_ready_i),
      .pop_o       (flash_cmd_o),
      .level_o     (queue_level)
  );

  assign queue_pop = flash_cmd_valid_o && flash_cmd_ready_i;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  thb_skid #(
      .T(thb_flash_cpl_t)
  ) u_cpl_in (
      .clk_i      (clk_gated),
      .rst_ni,
      .in_valid_i (flash_cpl_valid_i && ready_q),
      .in_ready_o (cpl_in_ready),
      .in_i       (flash_cpl_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_o      (head)
  );

  assign flash_cpl_ready_o = cpl_in_ready && ready_q;

  // An outstanding ID stays outstanding until its client takes it, so the
  // offer holds steady; an unknown ID leaves at once
  assign head_client = head.id[FlashCmdIdW-1-:FlashClientW];
  assign head_known = outstanding_q[head.id];
  assign head_take = head_valid && head_known && cpl_ready_i[head_client];
  assign head_drop = head_valid && !head_known;
  assign head_pop = head_take || head_drop;

  always_comb begin
    cpl_valid_o = '0;
    cpl_valid_o[head_client] = head_valid && head_known;
  end

  assign cpl_o = head;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      unknown_q <= 1'b0;
    end else begin
      unknown_q <= head_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding bitmap
  // ---------------------------------------------------------------------------
  // An ID is outstanding from the client's handshake until the client takes
  // its completion. A client reuses a tag only after that, but should a set
  // and a clear of one ID meet, the set belongs to the newer command and wins.
  always_comb begin
    outstanding_d = outstanding_q;
    if (head_take) begin
      outstanding_d[head.id] = 1'b0;
    end
    if (queue_push) begin
      outstanding_d[queue_in.id] = 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.flash_unknown_cpl = unknown_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(cmd_valid_known, cmd_valid_i)
  `THB_ASSERT_KNOWN(cpl_ready_known, cpl_ready_i)
  `THB_ASSERT_KNOWN(flash_cmd_ready_known, flash_cmd_ready_i)
  `THB_ASSERT_KNOWN(flash_cpl_valid_known, flash_cpl_valid_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  for (genvar c = 0; c < NumFlashClients; c++) begin : g_client_checks
    `THB_ASSERT_HANDSHAKE(cmd_stable, cmd_valid_i[c], cmd_ready_o[c], cmd_i[c])
    `THB_ASSERT_HANDSHAKE(cpl_stable, cpl_valid_o[c], cpl_ready_i[c], cpl_o)
  end
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT_HANDSHAKE(flash_cpl_stable, flash_cpl_valid_i, flash_cpl_ready_o, flash_cpl_i)
  `THB_ASSERT(queue_push_taken, queue_push |-> queue_ready)
  `THB_ASSERT(one_client_served, $onehot0(cpl_valid_o))
  `THB_ASSERT(local_tag_free, queue_push |-> !outstanding_q[queue_in.id])
  `THB_ASSERT(issued_id_outstanding, flash_cmd_valid_o |-> outstanding_q[flash_cmd_o.id])
  `THB_ASSERT_PAST(known_head_stays,
                   head_valid && head_known && !head_pop |=> head_valid && head_known)
  `THB_ASSERT(gate_open_on_accept, queue_push || queue_pop || head_pop |-> clk_en)
  `THB_COVER(unknown_dropped, head_drop)
  `THB_COVER(queue_full, queue_level == QueueLevelW'(QueueDepth))
  `THB_COVER(all_clients_waiting, cmd_valid_i == '1)
  `THB_COVER(completion_stalled, head_valid && head_known && !head_take && flash_cpl_valid_i)

endmodule
