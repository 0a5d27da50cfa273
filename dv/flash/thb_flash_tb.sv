// Flash command unit against models of its four clients and of the sequencers
module thb_flash_tb;
  import thb_pkg::*;

  localparam int NumClients = NumFlashClients;
  localparam int UsedTags = 48;  // local tags 48 to 63 are never issued
  localparam int NumIds = 2 ** FlashCmdIdW;
  localparam int MaxCycles = 400000;
  localparam int ResetGrant = 0;  // the packer

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  // DUT ports
  logic [NumClients-1:0] cmd_valid = '0;
  logic [NumClients-1:0] cmd_ready;
  thb_flash_cmd_t [NumClients-1:0] cmd = '0;
  logic [NumClients-1:0] cpl_valid;
  logic [NumClients-1:0] cpl_ready = '0;
  thb_flash_cpl_t cpl;
  logic flash_cmd_valid;
  logic flash_cmd_ready = 1'b0;
  thb_flash_cmd_t flash_cmd;
  logic flash_cpl_valid = 1'b0;
  logic flash_cpl_ready;
  thb_flash_cpl_t flash_cpl = '0;
  thb_event_t events;
  logic clk_en;

  thb_flash u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl),
      .flash_cmd_valid_o(flash_cmd_valid),
      .flash_cmd_ready_i(flash_cmd_ready),
      .flash_cmd_o      (flash_cmd),
      .flash_cpl_valid_i(flash_cpl_valid),
      .flash_cpl_ready_o(flash_cpl_ready),
      .flash_cpl_i      (flash_cpl),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  // Traffic knobs, in percent
  int unsigned issue_percent = 50;
  int unsigned port_ready_percent = 70;
  int unsigned client_ready_percent[NumClients] = '{default: 70};
  int unsigned cpl_percent = 70;
  int unsigned unknown_percent = 3;
  int unsigned max_delay = 200;
  bit issuing = 1'b1;
  bit [NumClients-1:0] client_active = '1;

  // Client state: tags in use, commands in the order they were accepted
  bit [UsedTags-1:0] tag_busy[NumClients];
  thb_flash_cmd_t issued[NumClients][$];
  bit cmd_taken[NumClients];

  // Sequencer state: commands received and completions due
  thb_flash_cpl_t seq_cpl[int];
  int seq_due[int];
  bit flash_cpl_taken;
  bit flash_cpl_unknown;

  // Completions sent by the sequencer and owed to clients
  thb_flash_cpl_t owed[int];

  // Counts
  int commands = 0;
  int delivered = 0;
  int unknown_sent = 0;
  int unknown_seen = 0;
  int en_cycles = 0;
  int all_cycles = 0;
  int first_cycle_offers = 0;
  int first_cycle_taken = 0;
  bit count_enable = 1'b0;

  // Clients of the commands sent after a reset, in the order they left
  bit watch_order = 1'b0;
  int sent_order[$];

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [FlashCmdIdW-1:0] make_id(int client, int tag);
    return {FlashClientW'(client), FlashLocalW'(tag)};
  endfunction

  function automatic thb_flash_cmd_t random_cmd();
    logic [$bits(thb_flash_cmd_t)-1:0] bits;
    for (int i = 0; i < $bits(thb_flash_cmd_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    return thb_flash_cmd_t'(bits);
  endfunction

  function automatic thb_flash_cpl_t random_cpl(logic [FlashCmdIdW-1:0] id);
    logic [$bits(thb_flash_cpl_t)-1:0] bits;
    thb_flash_cpl_t result;
    for (int i = 0; i < $bits(thb_flash_cpl_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    result = thb_flash_cpl_t'(bits);
    result.status = thb_flash_status_e'($urandom_range(4));
    result.id = id;
    return result;
  endfunction

  function automatic void clear_models();
    for (int c = 0; c < NumClients; c++) begin
      tag_busy[c] = '0;
      issued[c].delete();
    end
    seq_cpl.delete();
    seq_due.delete();
    owed.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at each edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test did not finish");
    end

    if (!rst_ni) begin
      if (cmd_ready != '0 || cpl_valid != '0 || flash_cmd_valid || flash_cpl_ready) begin
        fail("a port is ready or valid in reset");
      end
      clear_models();
      for (int c = 0; c < NumClients; c++) begin
        cmd_taken[c] = 1'b0;
      end
      flash_cpl_taken = 1'b0;
    end else begin
      if (count_enable) begin
        all_cycles++;
        en_cycles += int'(clk_en);
      end

      // Client commands taken
      for (int c = 0; c < NumClients; c++) begin
        cmd_taken[c] = cmd_valid[c] && cmd_ready[c];
        if (cmd_taken[c]) begin
          issued[c].push_back(cmd[c]);
          commands++;
        end
      end

      // Commands at the sequencer: each client's in its own order, payload
      // unchanged, ID rewritten to {client, local tag}
      if (flash_cmd_valid && flash_cmd_ready) begin
        int c;
        thb_flash_cmd_t expected;
        c = int'(flash_cmd.id[FlashCmdIdW-1-:FlashClientW]);
        if (issued[c].size() == 0) begin
          fail($sformatf("command id %02x from a client with nothing issued", flash_cmd.id));
        end else begin
          expected = issued[c].pop_front();
          expected.id = make_id(c, int'(expected.id[FlashLocalW-1:0]));
          if (flash_cmd != expected) begin
            fail($sformatf(
                 "command id %02x differs from client %0d's next (id %02x)",
                 flash_cmd.id,
                 c,
                 expected.id
                 ));
          end
          if (seq_cpl.exists(int'(flash_cmd.id))) begin
            fail($sformatf("id %02x sent twice", flash_cmd.id));
          end
          if (watch_order) begin
            sent_order.push_back(c);
          end
          seq_cpl[int'(flash_cmd.id)] = random_cpl(flash_cmd.id);
          seq_due[int'(flash_cmd.id)] = cycle + 1 + $urandom_range(max_delay);
        end
      end

      // Completions taken from the sequencer
      flash_cpl_taken = flash_cpl_valid && flash_cpl_ready;
      if (flash_cpl_taken) begin
        if (flash_cpl_unknown) begin
          unknown_sent++;
        end else begin
          owed[int'(flash_cpl.id)] = flash_cpl;
        end
      end

      // Completions at the clients: once each, to the owner, unchanged
      if (!$onehot0(cpl_valid)) begin
        fail("completion offered to two clients");
      end
      for (int c = 0; c < NumClients; c++) begin
        if (cpl_valid[c] && cpl_ready[c]) begin
          int id;
          id = int'(cpl.id);
          if (int'(cpl.id[FlashCmdIdW-1-:FlashClientW]) != c) begin
            fail($sformatf("completion id %02x delivered to client %0d", cpl.id, c));
          end else if (!owed.exists(id)) begin
            fail($sformatf("completion id %02x delivered but not owed", cpl.id));
          end else begin
            if (cpl != owed[id]) begin
              fail($sformatf("completion id %02x changed on the way", cpl.id));
            end
            owed.delete(id);
            tag_busy[c][cpl.id[FlashLocalW-1:0]] = 1'b0;
            delivered++;
          end
        end
      end

      if (events.flash_unknown_cpl) begin
        unknown_seen++;
      end
      begin
        thb_event_t others;
        others = events;
        others.flash_unknown_cpl = 1'b0;
        if (others != '0) begin
          fail("an event other than flash_unknown_cpl");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers after each edge
  // ---------------------------------------------------------------------------
  function automatic int pick_tag(int c);
    int start;
    start = $urandom_range(UsedTags - 1);
    for (int i = 0; i < UsedTags; i++) begin
      int tag;
      tag = (start + i) % UsedTags;
      if (!tag_busy[c][tag]) begin
        return tag;
      end
    end
    return -1;
  endfunction

  // Inputs change a little after the falling edge, so that a reset released
  // on that edge is seen, and the first cycle after it can carry traffic
  bit was_reset = 1'b1;

  always @(negedge clk_i) begin
    #1;
    if (rst_ni && was_reset) begin
      cmd_valid = '0;
      flash_cpl_valid = 1'b0;
    end
    was_reset = !rst_ni;
    if (!rst_ni) begin
      // Noise on every input during reset
      cmd_valid = NumClients'($urandom());
      cpl_ready = NumClients'($urandom());
      flash_cmd_ready = 1'($urandom());
      flash_cpl_valid = 1'($urandom());
      flash_cpl_unknown = 1'b0;
      for (int c = 0; c < NumClients; c++) begin
        cmd[c] = random_cmd();
      end
      flash_cpl = random_cpl(FlashCmdIdW'($urandom()));
    end else begin
      // Clients offer new commands once the last one was taken
      for (int c = 0; c < NumClients; c++) begin
        if (!cmd_valid[c] || cmd_taken[c]) begin
          int tag;
          cmd_valid[c] = 1'b0;
          tag = pick_tag(c);
          if (issuing && client_active[c] && tag >= 0 && $urandom_range(99) < issue_percent) begin
            cmd[c] = random_cmd();
            cmd[c].id[FlashLocalW-1:0] = FlashLocalW'(tag);
            tag_busy[c][tag] = 1'b1;
            cmd_valid[c] = 1'b1;
          end
        end
        cpl_ready[c] = $urandom_range(99) < client_ready_percent[c];
      end
      flash_cmd_ready = $urandom_range(99) < port_ready_percent;

      // Sequencer: any completion that is due, in any order, or an unknown ID
      if (!flash_cpl_valid || flash_cpl_taken) begin
        flash_cpl_valid   = 1'b0;
        flash_cpl_unknown = 1'b0;
        if ($urandom_range(99) < cpl_percent) begin
          int due[$];
          due.delete();
          foreach (seq_due[id]) begin
            if (seq_due[id] <= cycle) begin
              due.push_back(id);
            end
          end
          if ($urandom_range(99) < unknown_percent && issuing) begin
            flash_cpl = random_cpl(
              make_id(
                $urandom_range(
                    NumClients - 1
                ),
                UsedTags + $urandom_range(
                    NumIds / NumClients - UsedTags - 1))
            );
            flash_cpl_valid = 1'b1;
            flash_cpl_unknown = 1'b1;
          end else if (due.size() != 0) begin
            int id;
            id = due[$urandom_range(due.size()-1)];
            flash_cpl = seq_cpl[id];
            flash_cpl_valid = 1'b1;
            seq_cpl.delete(id);
            seq_due.delete(id);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic run(int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // Stop issuing, open every ready and wait until nothing is owed
  task automatic drain(string phase);
    issuing = 1'b0;
    port_ready_percent = 100;
    cpl_percent = 100;
    client_ready_percent = '{default: 100};
    for (int i = 0; i < 20000; i++) begin
      bit busy;
      busy = seq_cpl.size() != 0 || owed.size() != 0 || flash_cpl_valid || cmd_valid != '0;
      for (int c = 0; c < NumClients; c++) begin
        busy |= issued[c].size() != 0 || tag_busy[c] != '0;
      end
      if (!busy) begin
        break;
      end
      @(negedge clk_i);
    end
    run(8);
    for (int c = 0; c < NumClients; c++) begin
      if (issued[c].size() != 0 || tag_busy[c] != '0) begin
        fail($sformatf(
             "%s: client %0d still has %0d commands unsent, tags %h",
             phase,
             c,
             issued[c].size(),
             tag_busy[c]
             ));
      end
    end
    if (seq_cpl.size() != 0 || owed.size() != 0) begin
      fail($sformatf("%s: %0d completions owed", phase, seq_cpl.size() + owed.size()));
    end
    if (unknown_seen != unknown_sent) begin
      fail($sformatf(
           "%s: %0d unknown completions sent, %0d counted", phase, unknown_sent, unknown_seen));
    end
    issuing = 1'b1;
  endtask

  task automatic reset_now(int cycles);
    int lost;
    @(negedge clk_i);
    rst_ni = 1'b0;
    // Drops still in the completion path when reset hits are never counted
    lost   = unknown_sent - unknown_seen;
    if (lost < 0 || lost > 3) begin
      fail($sformatf("%0d unknown completions uncounted at reset", lost));
    end
    unknown_sent = 0;
    unknown_seen = 0;
    run(cycles);
    rst_ni = 1'b1;
  endtask

  // Commands held from the first cycle after reset leave round-robin from the
  // reset grant, skipping clients without one
  function automatic void check_reset_order(logic [NumClients-1:0] offered);
    int expected[$];
    for (int step = 0; step < NumClients; step++) begin
      int c;
      c = (ResetGrant + step) % NumClients;
      if (offered[c]) begin
        expected.push_back(c);
      end
    end
    if (sent_order.size() != expected.size()) begin
      fail($sformatf(
           "after reset, %0d commands left for %0d offered by clients %b",
           sent_order.size(),
           expected.size(),
           offered
           ));
      return;
    end
    foreach (expected[i]) begin
      if (sent_order[i] != expected[i]) begin
        fail($sformatf(
             "after reset, command %0d left from client %0d, expected client %0d (offered %b)",
             i,
             sent_order[i],
             expected[i],
             offered
             ));
      end
    end
  endfunction

  // A command offered by every active client in the first cycle after reset
  task automatic first_cycle_access(int take_cycles);
    int offers;
    int taken_before;
    logic [NumClients-1:0] offered;
    @(negedge clk_i);
    rst_ni = 1'b0;
    unknown_sent = 0;
    unknown_seen = 0;
    run(2);
    sent_order.delete();
    watch_order = 1'b1;
    issue_percent = 100;
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1;
    offered = cmd_valid;
    offers = $countones(offered);
    taken_before = commands;
    issue_percent = 0;
    run(take_cycles);
    first_cycle_offers += offers;
    first_cycle_taken += commands - taken_before;

    for (int i = 0; i < 200 && sent_order.size() < offers; i++) begin
      @(negedge clk_i);
    end
    check_reset_order(offered);
    watch_order = 1'b0;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    clear_models();
    run(3);
    rst_ni = 1'b1;

    case (test)
      "random": begin
        // Mixed rates, with backpressure on both sides and unknown IDs
        for (int phase = 0; phase < 12; phase++) begin
          issue_percent = $urandom_range(10, 100);
          port_ready_percent = $urandom_range(20, 100);
          cpl_percent = $urandom_range(20, 100);
          max_delay = phase % 3 == 0 ? 2 : phase % 3 == 1 ? 60 : 600;
          for (int c = 0; c < NumClients; c++) begin
            client_ready_percent[c] = $urandom_range(10, 100);
          end
          run(4000);
          drain($sformatf("phase %0d", phase));
        end
        // One client stalled for a long time while the others run
        client_ready_percent = '{default: 90};
        client_ready_percent[1] = 0;
        run(3000);
        drain("stalled client");
      end
      "reset": begin
        for (int round = 0; round < 30; round++) begin
          issue_percent = $urandom_range(20, 100);
          port_ready_percent = $urandom_range(30, 100);
          cpl_percent = $urandom_range(30, 100);
          max_delay = $urandom_range(1, 100);
          run($urandom_range(50, 1500));
          reset_now($urandom_range(1, 4));
          run($urandom_range(0, 200));
        end
        drain("after resets");
        port_ready_percent = 100;
        for (int round = 0; round < 10; round++) begin
          first_cycle_access(8);
        end
        if (first_cycle_offers != 40 || first_cycle_taken != 40) begin
          fail($sformatf(
               "first cycle after reset: %0d offers, %0d taken",
               first_cycle_offers,
               first_cycle_taken
               ));
        end
        drain("first cycle");
      end
      "reset_order": begin
        // Every client, then random sets of clients, with the port stalling
        for (int round = 0; round < 40; round++) begin
          client_active = round < 10 ? '1 : NumClients'($urandom_range(1, 2 ** NumClients - 1));
          port_ready_percent = round < 5 ? 100 : $urandom_range(20, 100);
          first_cycle_access(100);
        end
        client_active = '1;
        if (first_cycle_taken != first_cycle_offers || first_cycle_offers < 70) begin
          fail($sformatf(
               "first cycle after reset: %0d offers, %0d taken",
               first_cycle_offers,
               first_cycle_taken
               ));
        end
        drain("reset order");
      end
      "low_load": begin
        // About one command every 100 cycles, with prompt sequencers
        issue_percent = 0;
        port_ready_percent = 100;
        client_ready_percent = '{default: 100};
        cpl_percent = 100;
        unknown_percent = 0;
        max_delay = 50;
        count_enable = 1'b1;
        for (int i = 0; i < 40000; i++) begin
          issue_percent = $urandom_range(399) == 0 ? 100 : 0;
          @(negedge clk_i);
        end
        count_enable = 1'b0;
        drain("low load");
        $display("clock enable high on %0d of %0d cycles (%0.1f%%), %0d commands", en_cycles,
                 all_cycles, 100.0 * en_cycles / all_cycles, commands);
        if (en_cycles * 100 > all_cycles * 10) begin
          fail("clock enable high on more than 10% of cycles at low load");
        end
      end
      "throughput": begin
        // Every client always offering, then one client alone: one command
        // per cycle either way
        issue_percent = 100;
        port_ready_percent = 100;
        client_ready_percent = '{default: 100};
        cpl_percent = 100;
        unknown_percent = 0;
        max_delay = 20;
        for (int alone = 0; alone < 2; alone++) begin
          int start_commands;
          if (alone == 1) begin
            client_active = 4'b0100;
          end
          run(200);
          start_commands = commands;
          run(2000);
          $display("%s: %0d commands in 2000 cycles", alone ? "one client" : "four clients",
                   commands - start_commands);
          if (commands - start_commands < 1980) begin
            fail("fewer than one command per cycle");
          end
          drain("throughput");
          issuing = 1'b1;
        end
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("%0d commands, %0d completions delivered, %0d unknown dropped", commands, delivered,
             unknown_seen);
    if (delivered == 0) begin
      fail("no traffic");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test, errors);
    end
    $display("PASS %s", test);
    $finish;
  end

endmodule
