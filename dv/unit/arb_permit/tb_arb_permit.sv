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
  // Clock and reset
  // ===========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                 port_arb_req_valid [     NumPorts];
  port_req_t            port_arb_req       [     NumPorts];
  line_data_t           port_arb_req_wdata [     NumPorts];
  line_strb_t           port_arb_req_wstrb [     NumPorts];
  logic                 arb_port_req_ready [     NumPorts];
  pipe_op_t             snp_arb_op         [     NumBanks];
  logic                 arb_snp_ready      [     NumBanks];
  pipe_op_t             csr_arb_flush_op;
  logic                 arb_csr_flush_ready;
  logic                 mshr_arb_fill_req  [     NumBanks];
  logic                 mshr_arb_fill_group[     NumBanks];
  logic                 arb_mshr_fill_grant[     NumBanks];
  pipe_op_t             arb_tag_op_i       [     NumBanks];
  line_data_t           arb_data_wdata_i   [     NumBanks];
  line_strb_t           arb_data_wstrb_i   [     NumBanks];
  outcome_t             tag_outcome_t3     [     NumBanks];
  credit_return_t       mshr_arb_credit    [   NumBanks+1];
  part_idx_t            csr_arb_port_part  [     NumPorts];
  logic           [7:0] csr_arb_port_weight[     NumPorts];
  part_cfg_t            part_cfg           [NumPartitions];
  logic                 arb_csr_trk_full   [NumPartitions];

  dh_arb #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_arb_req_valid (port_arb_req_valid),
      .port_arb_req       (port_arb_req),
      .port_arb_req_wdata (port_arb_req_wdata),
      .port_arb_req_wstrb (port_arb_req_wstrb),
      .arb_port_req_ready (arb_port_req_ready),
      .snp_arb_op         (snp_arb_op),
      .arb_snp_ready      (arb_snp_ready),
      .csr_arb_flush_op   (csr_arb_flush_op),
      .arb_csr_flush_ready(arb_csr_flush_ready),
      .mshr_arb_fill_req  (mshr_arb_fill_req),
      .mshr_arb_fill_group(mshr_arb_fill_group),
      .arb_mshr_fill_grant(arb_mshr_fill_grant),
      .arb_tag_op_i       (arb_tag_op_i),
      .arb_data_wdata_i   (arb_data_wdata_i),
      .arb_data_wstrb_i   (arb_data_wstrb_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (mshr_arb_credit),
      .csr_arb_port_part  (csr_arb_port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .csr_arb_part_cfg   (part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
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
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_arb_req_valid[p] && arb_port_req_ready[p]) begin
          accepted[p]++;
          if (port_arb_req[p].replay) begin
            replay_in = 1'b1;
          end
          void'(queue[p].pop_front());
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (arb_tag_op_i[b].valid && (arb_tag_op_i[b].src == SrcPort)) begin
          if (arb_tag_op_i[b].credit) begin
            taken[arb_tag_op_i[b].port]++;
          end
          if (arb_tag_op_i[b].replay) begin
            replay_picked = 1'b1;
          end
        end
      end
    end
  end

  // Presentation of each queue head
  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      port_arb_req_valid[p] = (queue[p].size() != 0);
      port_arb_req[p]       = (queue[p].size() != 0) ? queue[p][0] : '0;
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic idle_inputs();
    for (int p = 0; p < NumPorts; p++) begin
      port_arb_req_valid[p]  = 1'b0;
      port_arb_req[p]        = '0;
      port_arb_req_wdata[p]  = '0;
      port_arb_req_wstrb[p]  = '0;
      csr_arb_port_part[p]   = (p < Members) ? part_idx_t'(0) : part_idx_t'(1);
      csr_arb_port_weight[p] = 8'd1;
      accepted[p]            = 0;
      taken[p]               = 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      snp_arb_op[b]          = '0;
      mshr_arb_fill_req[b]   = 1'b0;
      mshr_arb_fill_group[b] = 1'b0;
      tag_outcome_t3[b]      = '0;
    end
    for (int r = 0; r <= NumBanks; r++) begin
      mshr_arb_credit[r] = '0;
    end
    for (int n = 0; n < NumPartitions; n++) begin
      part_cfg[n]          = '0;
      part_cfg[n].way_mask = '1;
    end
    part_cfg[0].trk_reserve = 8'(Credits);
    csr_arb_flush_op        = '0;
    replay_in               = 1'b0;
    replay_picked           = 1'b0;
  endtask

  task automatic fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    $fatal(1, "tb_arb_permit failed");
  endtask

  initial begin
    port_req_t replay;
    int        waited;

    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // Bank 1 held by a snoop while port 4 fills both stage entries
    snp_arb_op[1].valid = 1'b1;
    snp_arb_op[1].src   = SrcSnoop;
    snp_arb_op[1].kind  = OpSnoop;
    snp_arb_op[1].addr  = make_line(200, 1);
    for (int p = 0; p < Members; p++) begin
      if (p == Victim) begin
        queue[p].push_back(read_req(1, 1));
        queue[p].push_back(read_req(2, 1));
      end else begin
        queue[p].push_back(read_req(10 + p, 0));
      end
    end
    repeat (6) @(negedge clk);
    if (accepted[Victim] != 2) begin
      fail($sformatf("port %0d stage took %0d of its two reads", Victim, accepted[Victim]));
    end
    snp_arb_op[1] = '0;

    // Every credit of the partition is now held by the reads of the other ports
    waited = 0;
    while ((taken[0] + taken[1] + taken[2] + taken[3] < Credits) && (waited < 100)) begin
      @(negedge clk);
      waited++;
    end
    $display("[%0d] credits taken per port: %0d %0d %0d %0d %0d", cycle, taken[0], taken[1],
             taken[2], taken[3], taken[4]);
    $display("[%0d] port %0d stage: head %0b spare %0b, permit %0b", cycle, Victim,
             u_arb.g_req[Victim].u_req.head_valid_q, u_arb.g_req[Victim].u_req.spare_valid_q,
             u_arb.port_permit[Victim]);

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
      @(negedge clk);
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
      mshr_arb_credit[NumBanks].valid = 1'b1;
      mshr_arb_credit[NumBanks].part  = part_idx_t'(0);
      @(negedge clk);
    end
    mshr_arb_credit[NumBanks] = '0;
    waited                    = 0;
    while ((taken[Victim] < 2) && (waited < ReplayLimit)) begin
      @(negedge clk);
      waited++;
    end
    if (taken[Victim] < 2) begin
      fail($sformatf("port %0d took %0d credits after the returns", Victim, taken[Victim]));
    end
    $display("TEST PASSED arb_permit");
    $finish;
  end

endmodule
