// -----------------------------------------------------------------------------
// tb_arb_snoop_line.sv : snoop pick behind interlocked partial writes
// -----------------------------------------------------------------------------
module tb_arb_snoop_line;
  import dh_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Writers 0 and 1 use way group 0, writers 2 and 3 way group 1, and every
  // writer keeps a partial-write replay presented to one of two lines of bank
  // 0, so the same-line interlock and the P+8 reservations of both groups are
  // busy in most cycles. Snoops to the same two lines are presented one at a
  // time and held until picked. A snoop waits at most one read-modify-write
  // for the interlock (InterlockCycles) and then at most HoldBound cycles for
  // the data ports (Dehradun-DCOH Architecture, section Lookup pick). The
  // interlock allows each line one write per InterlockCycles + 1 cycles, and
  // the bench must reach at least half of that.
  localparam int NumPorts = DefaultPorts;
  localparam int NumPartitions = DefaultPartitions;
  localparam int NumTrackers = DefaultTrackers;
  localparam int Writers = 4;
  localparam int InterlockCycles = 8;
  localparam int HoldBound = 6;
  localparam int Bound = InterlockCycles + HoldBound;
  localparam int Snoops = 400;
  localparam int Seed = 11;
  localparam int MaxCycles = 200000;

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
  // Writers and snoops
  // ===========================================================================
  line_addr_t pair       [2];
  int         gap        [Writers];
  logic       snoop_valid;
  line_addr_t snoop_line;
  int         snoop_wait;
  int         snoop_gap;
  int         snoops_done;
  int         worst;
  int         write_picks;

  function automatic line_addr_t make_line(int index);
    line_addr_t line;
    line                  = '0;
    line[BankWidth+:16]   = 16'(index + 1);
    line[BankWidth+16+:4] = 4'hA;
    return line;
  endfunction

  function automatic port_req_t write_replay(int port);
    port_req_t req;
    req        = '0;
    req.kind   = OpWrite;
    req.addr   = pair[$urandom_range(1)];
    req.full   = 1'b0;
    req.replay = 1'b1;
    req.trk    = trk_idx_t'(port);
    req.slot   = port_slot_t'(port);
    return req;
  endfunction

  // Accepts and picks, sampled on the clock edge that makes them
  logic [Writers-1:0] accepted;
  logic               snoop_picked;

  always @(posedge clk) begin
    for (int p = 0; p < Writers; p++) begin
      accepted[p] <= rst_n && port_arb_req_valid[p] && arb_port_req_ready[p];
    end
    snoop_picked <= rst_n && snoop_valid && arb_snp_ready[0];
    if (!rst_n) begin
      write_picks <= 0;
    end else if (arb_tag_op_i[0].valid && (arb_tag_op_i[0].src == SrcPort)) begin
      write_picks <= write_picks + 1;
    end
  end

  // Next write of each writer and next snoop, presented at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Writers; p++) begin
        if (accepted[p]) begin
          port_arb_req_valid[p] = 1'b0;
          gap[p]                = $urandom_range(2);
        end
        if (!port_arb_req_valid[p]) begin
          if (gap[p] > 0) begin
            gap[p]--;
          end else begin
            port_arb_req_valid[p] = 1'b1;
            port_arb_req[p]       = write_replay(p);
          end
        end
      end
      if (snoop_picked) begin
        snoops_done++;
        if (snoop_wait > worst) begin
          worst = snoop_wait;
        end
        snoop_valid = 1'b0;
        snoop_gap   = $urandom_range(40, 5);
      end else if (snoop_valid) begin
        snoop_wait++;
        if (snoop_wait > Bound) begin
          fail($sformatf("snoop of %h waited %0d cycles", snoop_line, snoop_wait));
        end
      end
      if (!snoop_valid) begin
        if (snoop_gap > 0) begin
          snoop_gap--;
        end else begin
          snoop_valid = 1'b1;
          snoop_line  = pair[$urandom_range(1)];
          snoop_wait  = 0;
        end
      end
    end
    snp_arb_op[0]       = '0;
    snp_arb_op[0].valid = snoop_valid;
    snp_arb_op[0].src   = SrcSnoop;
    snp_arb_op[0].kind  = OpSnoop;
    snp_arb_op[0].addr  = snoop_line;
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    $fatal(1, "tb_arb_snoop_line failed");
  endtask

  initial begin
    void'($urandom(Seed));
    pair[0] = make_line(0);
    pair[1] = make_line(1);
    rst_n   = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      port_arb_req_valid[p]  = 1'b0;
      port_arb_req[p]        = '0;
      port_arb_req_wdata[p]  = '0;
      port_arb_req_wstrb[p]  = '0;
      csr_arb_port_part[p]   = (p < Writers / 2) ? part_idx_t'(0) : part_idx_t'(1);
      csr_arb_port_weight[p] = 8'd1;
    end
    for (int p = 0; p < Writers; p++) begin
      gap[p] = 0;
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
    part_cfg[0].way_mask = way_mask_t'(8'h0F);
    part_cfg[1].way_mask = way_mask_t'(8'hF0);
    csr_arb_flush_op     = '0;
    snoop_valid          = 1'b0;
    snoop_line           = '0;
    snoop_wait           = 0;
    snoop_gap            = 20;
    snoops_done          = 0;
    worst                = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (snoops_done == Snoops);
    @(negedge clk);

    $display("%0d snoops, worst wait %0d cycles against %0d, %0d write picks in %0d cycles",
             snoops_done, worst, Bound, write_picks, cycle);
    if (write_picks * (InterlockCycles + 1) < cycle) begin
      fail($sformatf("lines not contended, %0d write picks", write_picks));
    end
    $display("TEST PASSED arb_snoop_line");
    $finish;
  end

endmodule
