// -----------------------------------------------------------------------------
// tb_arb_share.sv : tracker credit shares of a credit-short partition
// -----------------------------------------------------------------------------
module tb_arb_share;
  import dh_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Ports 0 and 1 share partition 0 and each keep 32 distinct-line reads
  // outstanding. A take comes back LoopCycles later as a returned credit, and
  // the read is presented again as a replay ReplayDelay cycles after that. The
  // served replay completes the read, and the port starts a new one. Each
  // setup runs with these fixed delays, with up to LoopJitter cycles added to
  // the first and 1 to ReplayJitter cycles for the second, and with the
  // credits of every Group cycles of takes returned together. In the parked
  // setups ParkPercent of the takes park at T3 instead, which returns the
  // credit in the outcome, and the read is presented again as a new credit
  // request ParkDelay cycles later. Only the takes that do not park count
  // towards a port's share. The park rate is high so that refunds often
  // arrive after a reload has raised the port's credit deficit to its cap.
  localparam int NumPorts = DefaultPorts;
  localparam int NumPartitions = DefaultPartitions;
  localparam int NumTrackers = DefaultTrackers;
  localparam int Members = 2;
  localparam int Outstanding = 32;
  localparam int LoopCycles = 150;
  localparam int LoopJitter = 12;
  localparam int ReplayDelay = 2;
  localparam int ReplayJitter = 4;
  localparam int Group = 8;
  localparam int ParkPercent = 60;
  localparam int ParkDelay = 8;
  localparam int T3Delay = 3;
  localparam int Seed = 7;
  localparam int WarmCycles = 3000;
  localparam int WindowCycles = 20000;
  localparam real Bound = 5.0;
  localparam int MaxCycles = 600000;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  tb_arb_if #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .MaxCycles    (MaxCycles)
  ) bus ();

  tb_arb_harness #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_harness (
      .bus(bus)
  );

  // ===========================================================================
  // Port and tracker model
  // ===========================================================================
  // A replay goes ahead of the port's new reads and displaces a presented
  // read that was not yet accepted, as the port's presentation does. The
  // port reports the new reads queued behind the presented request.
  port_req_t  queue        [NumPorts] [$];
  int         line_next    [NumPorts];
  longint     taken        [NumPorts];
  longint     full_cycles;
  int         credit_due;
  bit         jitter;
  int         group_cycles;
  longint     event_cycle  [$];
  int         event_port   [$];
  line_addr_t event_addr   [$];
  longint     replay_cycle [$];
  int         replay_port  [$];
  line_addr_t replay_addr  [$];
  bit         parking;
  outcome_t   park_outcome [$];
  int         park_wait    [$];
  longint     again_cycle  [$];
  int         again_port   [$];
  line_addr_t again_addr   [$];

  function automatic line_addr_t make_line(int port, int index);
    line_addr_t line;
    line                = '0;
    line[BankWidth-1:0] = BankWidth'(index);
    line[BankWidth+:16] = 16'(index >> BankWidth);
    line[BankWidth+16+:4] = 4'(port);
    return line;
  endfunction

  function automatic port_req_t read_req(int port);
    port_req_t req;
    req       = '0;
    req.kind  = OpRead;
    req.addr  = make_line(port, line_next[port]);
    req.alloc = 1'b1;
    req.slot  = port_slot_t'(line_next[port]);
    line_next[port]++;
    return req;
  endfunction

  function automatic longint loop_delay();
    longint due;
    due = longint'(bus.cycle) + longint'(LoopCycles) +
        (jitter ? longint'($urandom_range(LoopJitter)) : 0);
    if (group_cycles > 1) begin
      due = (due + longint'(group_cycles) - 1) / longint'(group_cycles) * longint'(group_cycles);
    end
    return due - longint'(bus.cycle);
  endfunction

  function automatic longint replay_delay();
    return jitter ? longint'($urandom_range(ReplayJitter, 1)) : longint'(ReplayDelay);
  endfunction

  // Accepts, takes and replays, sampled on the clock edge that makes them
  always @(posedge bus.clk) begin
    if (bus.rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (bus.port_arb_req_valid[p] && bus.arb_port_req_ready[p]) begin
          void'(queue[p].pop_front());
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (bus.arb_tag_op_i[b].valid && (bus.arb_tag_op_i[b].src == SrcPort)) begin
          int p;
          p = int'(bus.arb_tag_op_i[b].port);
          if (bus.arb_tag_op_i[b].credit && parking && ($urandom_range(99) < ParkPercent)) begin
            outcome_t park;
            park               = '0;
            park.valid         = 1'b1;
            park.src           = SrcPort;
            park.kind          = OpRead;
            park.outcome       = OutParkSet;
            park.port          = port_idx_t'(p);
            park.part          = part_idx_t'(0);
            park.addr          = bus.arb_tag_op_i[b].addr;
            park.credit_return = 1'b1;
            park_outcome.push_back(park);
            park_wait.push_back(T3Delay);
          end else if (bus.arb_tag_op_i[b].credit) begin
            taken[p]++;
            event_cycle.push_back(longint'(bus.cycle) + loop_delay());
            event_port.push_back(p);
            event_addr.push_back(bus.arb_tag_op_i[b].addr);
          end else if (bus.arb_tag_op_i[b].replay) begin
            queue[p].push_back(read_req(p));
          end
        end
      end
      if (bus.arb_csr_trk_full[0]) begin
        full_cycles++;
      end
    end
  end

  // Credit returns, T3 outcomes of parked takes, replays and the presentation
  // of each queue head
  always @(negedge bus.clk) begin
    for (int r = 0; r <= NumBanks; r++) begin
      bus.mshr_arb_credit[r] = '0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      bus.tag_outcome_t3[b] = '0;
    end
    if (bus.rst_n) begin
      for (int i = park_wait.size() - 1; i >= 0; i--) begin
        park_wait[i]--;
        if (park_wait[i] == 0) begin
          bus.tag_outcome_t3[park_outcome[i].addr[BankWidth-1:0]] = park_outcome[i];
          again_cycle.push_back(longint'(bus.cycle) + longint'(ParkDelay));
          again_port.push_back(int'(park_outcome[i].port));
          again_addr.push_back(park_outcome[i].addr);
          park_outcome.delete(i);
          park_wait.delete(i);
        end
      end
      for (int i = again_cycle.size() - 1; i >= 0; i--) begin
        if (again_cycle[i] <= longint'(bus.cycle)) begin
          port_req_t again;
          again       = '0;
          again.kind  = OpRead;
          again.addr  = again_addr[i];
          again.alloc = 1'b1;
          again.slot  = port_slot_t'(again_addr[i]);
          queue[again_port[i]].push_front(again);
          again_cycle.delete(i);
          again_port.delete(i);
          again_addr.delete(i);
        end
      end
      for (int i = event_cycle.size() - 1; i >= 0; i--) begin
        if (event_cycle[i] <= longint'(bus.cycle)) begin
          credit_due++;
          replay_cycle.push_back(event_cycle[i] + replay_delay());
          replay_port.push_back(event_port[i]);
          replay_addr.push_back(event_addr[i]);
          event_cycle.delete(i);
          event_port.delete(i);
          event_addr.delete(i);
        end
      end
      for (int r = 0; (r <= NumBanks) && (credit_due > 0); r++) begin
        bus.mshr_arb_credit[r].valid = 1'b1;
        bus.mshr_arb_credit[r].part  = part_idx_t'(0);
        credit_due--;
      end
      for (int i = replay_cycle.size() - 1; i >= 0; i--) begin
        if (replay_cycle[i] <= longint'(bus.cycle)) begin
          port_req_t replay;
          replay        = '0;
          replay.kind   = OpRead;
          replay.addr   = replay_addr[i];
          replay.alloc  = 1'b1;
          replay.replay = 1'b1;
          replay.trk    = trk_idx_t'(replay_addr[i]);
          queue[replay_port[i]].push_front(replay);
          replay_cycle.delete(i);
          replay_port.delete(i);
          replay_addr.delete(i);
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      bus.port_arb_req_valid[p] = bus.rst_n && (queue[p].size() != 0);
      bus.port_arb_req[p]       = (queue[p].size() != 0) ? queue[p][0] : '0;
      for (int k = 1; k < queue[p].size(); k++) begin
        bus.port_arb_req[p].credit_wait |= !queue[p][k].replay;
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic idle_inputs();
    bus.idle();
    for (int p = 0; p < NumPorts; p++) begin
      bus.csr_arb_port_part[p] = (p < Members) ? part_idx_t'(0) : part_idx_t'(1);
      queue[p].delete();
      line_next[p] = 0;
      taken[p]     = 0;
    end
    full_cycles      = 0;
    credit_due       = 0;
    event_cycle.delete();
    event_port.delete();
    event_addr.delete();
    replay_cycle.delete();
    replay_port.delete();
    replay_addr.delete();
    park_outcome.delete();
    park_wait.delete();
    again_cycle.delete();
    again_port.delete();
    again_addr.delete();
  endtask

  task automatic fail(string message);
    $display("[%0d] FAIL: %s", bus.cycle, message);
    $fatal(1, "tb_arb_share failed");
  endtask

  // One setup from reset: weights before and after the warm-up, partition 0's
  // reserve and cap, and partition 1's reserve, which sets the shared pool
  task automatic run_case(string name, logic [7:0] warm_weight[Members],
                          logic [7:0] weight[Members], int cap, int other_reserve,
                          output real worst);
    longint start[Members];
    longint counts[Members];
    longint full_start;
    string  label;
    real    total;
    real    weight_sum;

    label = name;
    if (jitter) begin
      label = {name, ", varied delays"};
    end
    if (group_cycles > 1) begin
      label = {name, ", grouped returns"};
    end
    if (parking) begin
      label = {name, ", parked takes"};
    end
    bus.rst_n = 1'b0;
    idle_inputs();
    for (int p = 0; p < Members; p++) begin
      bus.csr_arb_port_weight[p] = warm_weight[p];
    end
    bus.part_cfg[0].trk_pool_cap = 8'(cap);
    bus.part_cfg[1].trk_reserve  = 8'(other_reserve);
    repeat (4) @(negedge bus.clk);
    bus.rst_n = 1'b1;
    repeat (4) @(negedge bus.clk);
    for (int p = 0; p < Members; p++) begin
      for (int k = 0; k < Outstanding; k++) begin
        queue[p].push_back(read_req(p));
      end
    end

    repeat (WarmCycles) @(negedge bus.clk);
    for (int p = 0; p < Members; p++) begin
      bus.csr_arb_port_weight[p] = weight[p];
      start[p]               = taken[p];
    end
    full_start = full_cycles;
    repeat (WindowCycles) @(negedge bus.clk);

    total      = 0.0;
    weight_sum = 0.0;
    for (int p = 0; p < Members; p++) begin
      counts[p] = taken[p] - start[p];
      total += real'(counts[p]);
      weight_sum += real'((weight[p] == 8'd0) ? 8'd1 : weight[p]);
    end
    worst = 0.0;
    for (int p = 0; p < Members; p++) begin
      real share;
      real dev;
      share = total * real'((weight[p] == 8'd0) ? 8'd1 : weight[p]) / weight_sum;
      dev   = (real'(counts[p]) - share) / share * 100.0;
      $display(
          "%s: port %0d weight %0d takes %0d (%0.1f%% of %0.0f), share %0.1f, deviation %0.2f%%",
          label, p, weight[p], counts[p], real'(counts[p]) * 100.0 / total, total, share, dev);
      if ((dev > worst) || (-dev > worst)) begin
        worst = (dev < 0.0) ? -dev : dev;
      end
    end
    $display("%s: tracker-full cycles %0d of %0d", label, full_cycles - full_start, WindowCycles);
    if (full_cycles == full_start) begin
      fail($sformatf("%s: the partition never ran short of credits", label));
    end
  endtask

  initial begin
    logic [7:0] zero[Members];
    logic [7:0] three_one[Members];
    logic [7:0] equal[Members];
    real        dev[14];
    real        worst;

    void'($urandom(Seed));
    zero      = '{8'd0, 8'd0};
    three_one = '{8'd3, 8'd1};
    equal     = '{8'd1, 8'd1};

    for (int k = 0; k < 3; k++) begin
      jitter = (k == 1);
      group_cycles  = (k == 2) ? Group : 1;
      run_case("cap 16 at 3:1", three_one, three_one, 16, 0, dev[4*k]);
      run_case("pool 16 at 3:1", three_one, three_one, 255, NumTrackers - 16, dev[4*k+1]);
      run_case("cap 16 from 0:0 to 3:1", zero, three_one, 16, 0, dev[4*k+2]);
      run_case("cap 16 at 1:1", equal, equal, 16, 0, dev[4*k+3]);
    end
    jitter       = 1'b0;
    group_cycles = 1;
    parking      = 1'b1;
    run_case("pool 32 at 3:1", three_one, three_one, 255, NumTrackers - 32, dev[12]);
    run_case("pool 32 at 1:1", equal, equal, 255, NumTrackers - 32, dev[13]);
    parking = 1'b0;

    worst = 0.0;
    foreach (dev[i]) begin
      if (dev[i] > worst) begin
        worst = dev[i];
      end
    end
    $display("worst deviation %0.2f%% against %0.1f%%", worst, Bound);
    if (worst > Bound) begin
      fail($sformatf("a port was %0.2f%% off its credit share", worst));
    end
    $display("TEST PASSED arb_share");
    $finish;
  end

endmodule
