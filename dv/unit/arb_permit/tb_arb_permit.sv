// -----------------------------------------------------------------------------
// tb_arb_permit.sv : replay entry after a dropped credit permit
// -----------------------------------------------------------------------------
module tb_arb_permit;
  import dh_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Five ports share a partition of four credits, so one grant to every port
  // over-commits it and the kept permits are dropped a cycle later. Port 4
  // reads in bank 1, which a snoop holds while its second read is accepted.
  localparam int NumPorts = DefaultPorts;
  localparam int NumPartitions = DefaultPartitions;
  localparam int NumTrackers = DefaultTrackers;
  localparam int Members = 5;
  localparam int Victim = 4;
  localparam int Credits = 4;
  localparam int ReplayLimit = 500;
  localparam int MaxCycles = 5000;
  localparam trk_idx_t ReplayTracker = trk_idx_t'(9);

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
  // Port queues
  // ===========================================================================
  port_req_t queue      [NumPorts][$];
  int        accepted   [NumPorts];
  int        taken      [NumPorts];
  logic      replay_in;
  logic      replay_picked;

  function automatic line_addr_t make_line(int tag, int bank);
    line_addr_t line;
    line                = '0;
    line[BankWidth-1:0] = BankWidth'(bank);
    line[BankWidth+:8]  = 8'(tag);
    return line;
  endfunction

  function automatic port_req_t read_req(int tag, int bank);
    port_req_t req;
    req       = '0;
    req.kind  = OpRead;
    req.addr  = make_line(tag, bank);
    req.alloc = 1'b1;
    req.slot  = port_slot_t'(tag);
    return req;
  endfunction

  // Accepts and picks, sampled on the clock edge that makes them
  always @(posedge bus.clk) begin
    if (bus.rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (bus.port_arb_req_valid[p] && bus.arb_port_req_ready[p]) begin
          accepted[p]++;
          if (bus.port_arb_req[p].replay) begin
            replay_in = 1'b1;
          end
          void'(queue[p].pop_front());
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (bus.arb_tag_op_i[b].valid && (bus.arb_tag_op_i[b].src == SrcPort)) begin
          if (bus.arb_tag_op_i[b].credit) begin
            taken[bus.arb_tag_op_i[b].port]++;
          end
          if (bus.arb_tag_op_i[b].replay) begin
            replay_picked = 1'b1;
          end
        end
      end
    end
  end

  // Presentation of each queue head
  always @(negedge bus.clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      bus.port_arb_req_valid[p] = (queue[p].size() != 0);
      bus.port_arb_req[p]       = (queue[p].size() != 0) ? queue[p][0] : '0;
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic idle_inputs();
    bus.idle();
    for (int p = 0; p < NumPorts; p++) begin
      bus.csr_arb_port_part[p] = (p < Members) ? part_idx_t'(0) : part_idx_t'(1);
      accepted[p]              = 0;
      taken[p]                 = 0;
    end
    bus.part_cfg[0].trk_reserve = 8'(Credits);
    replay_in               = 1'b0;
    replay_picked           = 1'b0;
  endtask

  task automatic fail(string message);
    $display("[%0d] FAIL: %s", bus.cycle, message);
    $fatal(1, "tb_arb_permit failed");
  endtask

  initial begin
    port_req_t replay;
    int        waited;

    bus.rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge bus.clk);
    bus.rst_n = 1'b1;
    repeat (20) @(negedge bus.clk);

    // Bank 1 held by a snoop while port 4 fills both stage entries
    bus.snp_arb_op[1].valid = 1'b1;
    bus.snp_arb_op[1].src   = SrcSnoop;
    bus.snp_arb_op[1].kind  = OpSnoop;
    bus.snp_arb_op[1].addr  = make_line(200, 1);
    for (int p = 0; p < Members; p++) begin
      if (p == Victim) begin
        queue[p].push_back(read_req(1, 1));
        queue[p].push_back(read_req(2, 1));
      end else begin
        queue[p].push_back(read_req(10 + p, 0));
      end
    end
    repeat (6) @(negedge bus.clk);
    if (accepted[Victim] != 2) begin
      fail($sformatf("port %0d stage took %0d of its two reads", Victim, accepted[Victim]));
    end
    bus.snp_arb_op[1] = '0;

    // Every credit of the partition is now held by the reads of the other ports
    waited = 0;
    while ((taken[0] + taken[1] + taken[2] + taken[3] < Credits) && (waited < 100)) begin
      @(negedge bus.clk);
      waited++;
    end
    $display("[%0d] credits taken per port: %0d %0d %0d %0d %0d", bus.cycle, taken[0], taken[1],
             taken[2], taken[3], taken[4]);
    $display("[%0d] port %0d stage: head %0b spare %0b, permit %0b", bus.cycle, Victim,
             u_harness.u_arb.g_req[Victim].u_req.head_valid_q,
             u_harness.u_arb.g_req[Victim].u_req.spare_valid_q,
             u_harness.u_arb.port_permit[Victim]);

    // The trackers holding those credits wait for a replay of port 4. The
    // replay must enter the stage and be picked, or no credit ever returns.
    replay        = '0;
    replay.kind   = OpWrite;
    replay.addr   = make_line(30, 2);
    replay.full   = 1'b1;
    replay.slot   = port_slot_t'(30);
    replay.replay = 1'b1;
    replay.trk    = ReplayTracker;
    queue[Victim].push_back(replay);
    waited = 0;
    while (!replay_picked && (waited < ReplayLimit)) begin
      @(negedge bus.clk);
      waited++;
    end
    if (!replay_picked) begin
      fail($sformatf(
           {
             "replay of port %0d not picked in %0d cycles (accepted %0d): the stage ",
             "holds a credit read behind a head whose permit was dropped"
           },
           Victim,
           ReplayLimit,
           replay_in
           ));
    end

    // Credits come back once the replay is done, and the reads follow
    for (int r = 0; r < Credits; r++) begin
      bus.mshr_arb_credit[NumBanks].valid = 1'b1;
      bus.mshr_arb_credit[NumBanks].part  = part_idx_t'(0);
      @(negedge bus.clk);
    end
    bus.mshr_arb_credit[NumBanks] = '0;
    waited                    = 0;
    while ((taken[Victim] < 2) && (waited < ReplayLimit)) begin
      @(negedge bus.clk);
      waited++;
    end
    if (taken[Victim] < 2) begin
      fail($sformatf("port %0d took %0d credits after the returns", Victim, taken[Victim]));
    end
    $display("TEST PASSED arb_permit");
    $finish;
  end

endmodule
