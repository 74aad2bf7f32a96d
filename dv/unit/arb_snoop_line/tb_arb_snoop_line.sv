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
  // the bench must reach at least half of that. A second phase snoops a third
  // line that no writer touches, so each snoop is clear of the interlock at once
  // and must be picked within HoldBound cycles while the writers present their
  // partial writes without a gap.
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
  int         phase;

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

  always @(posedge bus.clk) begin
    for (int p = 0; p < Writers; p++) begin
      accepted[p] <= bus.rst_n && bus.port_arb_req_valid[p] && bus.arb_port_req_ready[p];
    end
    snoop_picked <= bus.rst_n && snoop_valid && bus.arb_snp_ready[0];
    if (!bus.rst_n) begin
      write_picks <= 0;
    end else if (bus.arb_tag_op_i[0].valid && (bus.arb_tag_op_i[0].src == SrcPort)) begin
      write_picks <= write_picks + 1;
    end
  end

  // Next write of each writer and next snoop, presented at the falling edge
  always @(negedge bus.clk) begin
    if (bus.rst_n) begin
      for (int p = 0; p < Writers; p++) begin
        if (accepted[p]) begin
          bus.port_arb_req_valid[p] = 1'b0;
          gap[p]                = (phase == 0) ? $urandom_range(2) : 0;
        end
        if (!bus.port_arb_req_valid[p]) begin
          if (gap[p] > 0) begin
            gap[p]--;
          end else begin
            bus.port_arb_req_valid[p] = 1'b1;
            bus.port_arb_req[p]       = write_replay(p);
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
        if (snoop_wait > ((phase == 0) ? Bound : HoldBound)) begin
          fail($sformatf("snoop of %h waited %0d cycles", snoop_line, snoop_wait));
        end
      end
      if (!snoop_valid) begin
        if (snoop_gap > 0) begin
          snoop_gap--;
        end else begin
          snoop_valid = 1'b1;
          snoop_line  = (phase == 0) ? pair[$urandom_range(1)] : make_line(2);
          snoop_wait  = 0;
        end
      end
    end
    bus.snp_arb_op[0]       = '0;
    bus.snp_arb_op[0].valid = snoop_valid;
    bus.snp_arb_op[0].src   = SrcSnoop;
    bus.snp_arb_op[0].kind  = OpSnoop;
    bus.snp_arb_op[0].addr  = snoop_line;
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  task automatic fail(string message);
    $display("[%0d] FAIL: %s", bus.cycle, message);
    $fatal(1, "tb_arb_snoop_line failed");
  endtask

  initial begin
    void'($urandom(Seed));
    pair[0] = make_line(0);
    pair[1] = make_line(1);
    bus.rst_n = 1'b0;
    bus.idle();
    for (int p = 0; p < NumPorts; p++) begin
      bus.csr_arb_port_part[p] = (p < Writers / 2) ? part_idx_t'(0) : part_idx_t'(1);
    end
    for (int p = 0; p < Writers; p++) begin
      gap[p] = 0;
    end
    bus.part_cfg[0].way_mask = way_mask_t'(8'h0F);
    bus.part_cfg[1].way_mask = way_mask_t'(8'hF0);
    snoop_valid          = 1'b0;
    snoop_line           = '0;
    snoop_wait           = 0;
    snoop_gap            = 20;
    snoops_done          = 0;
    worst                = 0;
    phase                = 0;

    repeat (4) @(negedge bus.clk);
    bus.rst_n = 1'b1;
    wait (snoops_done == Snoops);
    @(negedge bus.clk);

    $display("%0d snoops, worst wait %0d cycles against %0d, %0d write picks in %0d cycles",
             snoops_done, worst, Bound, write_picks, bus.cycle);
    if (write_picks * (InterlockCycles + 1) < bus.cycle) begin
      fail($sformatf("lines not contended, %0d write picks", write_picks));
    end

    // snoops clear of the interlock beside back-to-back writes
    phase       = 1;
    worst       = 0;
    wait (snoops_done == 2 * Snoops);
    @(negedge bus.clk);
    $display("%0d snoops of an unwritten line, worst wait %0d cycles against %0d", Snoops, worst,
             HoldBound);
    $display("TEST PASSED arb_snoop_line");
    $finish;
  end

endmodule
