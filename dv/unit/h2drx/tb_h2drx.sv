// -----------------------------------------------------------------------------
// tb_h2drx.sv : late and repeated pulls of entries and trackers
// -----------------------------------------------------------------------------
module tb_h2drx;
  import dh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned NumTrackers = 32;
  localparam int unsigned Entry = 5;
  localparam int unsigned Tracker = 9;
  localparam int unsigned MaxGap = 4;
  localparam int unsigned Settle = 12;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic          clk;
  logic          rst_n;
  logic          h2d_rsp_valid;
  h2d_rsp_t      h2d_rsp;
  logic          h2d_rsp_credit_return;
  logic          h2d_data_valid;
  h2d_data_t     h2d_data;
  logic          h2d_data_credit_return;
  trk_status_t   mshr_h2drx_status    [NumTrackers];
  evict_status_t evict_h2drx_status   [NumEvictEntries];
  trk_go_t       h2drx_mshr_go;
  trk_data_t     h2drx_mshr_data;
  line_data_t    h2drx_mshr_data_line;
  evict_rsp_t    h2drx_evict_rsp;
  proto_err_t    h2drx_csr_proto;

  dh_h2drx #(
      .NumTrackers(NumTrackers)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .h2d_rsp_valid         (h2d_rsp_valid),
      .h2d_rsp               (h2d_rsp),
      .h2d_rsp_credit_return (h2d_rsp_credit_return),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data              (h2d_data),
      .h2d_data_credit_return(h2d_data_credit_return),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .evict_h2drx_status    (evict_h2drx_status),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .h2drx_csr_proto       (h2drx_csr_proto)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Eviction entry
  // ===========================================================================
  // The entry follows the eviction table: GO and pull are recorded from the
  // cycle after their delivery, and a clean entry with its GO is released at
  // the end of that cycle. A dirty entry stays live until the sequence frees
  // it, as one that still waits for its victim line.
  logic entry_live;
  logic entry_dirty;
  logic entry_go_seen;
  logic entry_go_err;
  logic entry_pulled;
  logic entry_load;
  logic entry_free;

  always_ff @(posedge clk) begin
    if (entry_load) begin
      entry_live    <= 1'b1;
      entry_go_seen <= 1'b0;
      entry_go_err  <= 1'b0;
      entry_pulled  <= 1'b0;
    end else begin
      if (entry_live && entry_go_seen && !entry_dirty) entry_live <= 1'b0;
      if (entry_free) entry_live <= 1'b0;
      if (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
          h2drx_evict_rsp.evict == evict_idx_t'(Entry)) begin
        if (h2drx_evict_rsp.opcode != H2dWritePull) begin
          entry_go_seen <= 1'b1;
          entry_go_err  <= h2drx_evict_rsp.state == GoErr;
        end
        if (h2drx_evict_rsp.opcode == H2dWritePull ||
            (h2drx_evict_rsp.opcode == H2dGoWritePull && h2drx_evict_rsp.state != GoErr))
          entry_pulled <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write tracker
  // ===========================================================================
  // The tracker follows the tracker table: GO and pull are recorded from the
  // cycle after their delivery, and the tracker stays live, as one that waits
  // for its release.
  logic trk_go_seen;
  logic trk_go_err;
  logic trk_pulled;
  logic trk_load;

  always_ff @(posedge clk) begin
    if (trk_load) begin
      trk_go_seen <= 1'b0;
      trk_go_err  <= 1'b0;
      trk_pulled  <= 1'b0;
    end else begin
      if (h2drx_mshr_go.valid && h2drx_mshr_go.trk == trk_idx_t'(Tracker)) begin
        trk_go_seen <= 1'b1;
        trk_go_err  <= h2drx_mshr_go.state == GoErr;
      end
      if (h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker &&
          h2drx_evict_rsp.trk == trk_idx_t'(Tracker))
        trk_pulled <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) mshr_h2drx_status[t] = '0;
    for (int unsigned e = 0; e < NumEvictEntries; e++) evict_h2drx_status[e] = '0;
    evict_h2drx_status[Entry].live    = entry_live;
    evict_h2drx_status[Entry].go_seen = entry_go_seen;
    evict_h2drx_status[Entry].go_err  = entry_go_err;
    evict_h2drx_status[Entry].pulled  = entry_pulled;
    evict_h2drx_status[Entry].dirty   = entry_dirty;
    mshr_h2drx_status[Tracker].live    = 1'b1;
    mshr_h2drx_status[Tracker].kind    = TrkItoMWr;
    mshr_h2drx_status[Tracker].go_seen = trk_go_seen;
    mshr_h2drx_status[Tracker].go_err  = trk_go_err;
    mshr_h2drx_status[Tracker].pulled  = trk_pulled;
  end

  // ===========================================================================
  // Host side
  // ===========================================================================
  int rsp_credits;
  int pull_errors;
  int pull_deliveries;
  int entry_go_twice;
  int entry_deliveries;
  int trk_pull_errors;
  int trk_pull_deliveries;
  int trk_go_deliveries;
  int trk_go_twice;
  int other_errors;
  int errors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits <= 0;
    end else begin
      rsp_credits <= rsp_credits + int'(h2d_rsp_credit_return) - int'(h2d_rsp_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_errors         <= 0;
      pull_deliveries     <= 0;
      entry_go_twice      <= 0;
      entry_deliveries    <= 0;
      trk_pull_errors     <= 0;
      trk_pull_deliveries <= 0;
      trk_go_deliveries   <= 0;
      trk_go_twice        <= 0;
      other_errors        <= 0;
    end else begin
      if (h2drx_csr_proto.valid && h2drx_csr_proto.kind == ProtoPullIdle &&
          h2drx_csr_proto.cqid == {CqidEvict, (CqidWidth - 1)'(Entry)})
        pull_errors <= pull_errors + 1;
      else if (h2drx_csr_proto.valid && h2drx_csr_proto.kind == ProtoGoTwice &&
               h2drx_csr_proto.cqid == {CqidEvict, (CqidWidth - 1)'(Entry)})
        entry_go_twice <= entry_go_twice + 1;
      else if (h2drx_csr_proto.valid && h2drx_csr_proto.kind == ProtoPullIdle &&
               h2drx_csr_proto.cqid == {CqidTracker, (CqidWidth - 1)'(Tracker)})
        trk_pull_errors <= trk_pull_errors + 1;
      else if (h2drx_csr_proto.valid && h2drx_csr_proto.kind == ProtoGoTwice &&
               h2drx_csr_proto.cqid == {CqidTracker, (CqidWidth - 1)'(Tracker)})
        trk_go_twice <= trk_go_twice + 1;
      else if (h2drx_csr_proto.valid) other_errors <= other_errors + 1;
      if (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
          h2drx_evict_rsp.opcode == H2dWritePull)
        pull_deliveries <= pull_deliveries + 1;
      if (h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker)
        entry_deliveries <= entry_deliveries + 1;
      if (h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker)
        trk_pull_deliveries <= trk_pull_deliveries + 1;
      if (h2drx_mshr_go.valid) trk_go_deliveries <= trk_go_deliveries + 1;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // A CleanEvict answered GO-I frees its entry, so a WritePull that follows
  // names an idle entry and must be logged ProtoPullIdle and not delivered,
  // whatever the gap between the two messages.
  initial begin
    rst_n          = 1'b0;
    h2d_rsp_valid  = 1'b0;
    h2d_rsp        = '0;
    h2d_data_valid = 1'b0;
    h2d_data       = '0;
    entry_load     = 1'b0;
    entry_free     = 1'b0;
    entry_dirty    = 1'b0;
    trk_load       = 1'b1;
    errors         = 0;
    repeat (4) @(posedge clk);
    rst_n    = 1'b1;
    trk_load = 1'b0;

    for (int unsigned gap = 1; gap <= MaxGap; gap++) begin
      automatic int errors_before = pull_errors;
      automatic int deliveries_before = pull_deliveries;
      while (rsp_credits < 2) @(posedge clk);
      @(negedge clk);
      entry_load = 1'b1;
      @(negedge clk);
      entry_load = 1'b0;

      @(negedge clk);
      h2d_rsp_valid  = 1'b1;
      h2d_rsp        = '0;
      h2d_rsp.opcode = H2dGo;
      h2d_rsp.state  = GoI;
      h2d_rsp.cqid   = {CqidEvict, (CqidWidth - 1)'(Entry)};
      @(negedge clk);
      h2d_rsp_valid = 1'b0;
      repeat (gap - 1) @(negedge clk);
      h2d_rsp_valid  = 1'b1;
      h2d_rsp.opcode = H2dWritePull;
      h2d_rsp.uqid   = 12'h0a5;
      @(negedge clk);
      h2d_rsp_valid = 1'b0;
      repeat (Settle) @(posedge clk);

      if (pull_errors != errors_before + 1) begin
        $display("ERROR WritePull %0d cycles after GO-I of a CleanEvict: %0d ProtoPullIdle logged",
                 gap, pull_errors - errors_before);
        errors++;
      end
      if (pull_deliveries != deliveries_before) begin
        $display("ERROR WritePull %0d cycles after GO-I of a CleanEvict delivered to the entry",
                 gap);
        errors++;
      end
    end

    // A write tracker takes one pull. A second pull, whether WritePull or
    // GO_WritePull and however close behind the first, is logged ProtoPullIdle
    // and dropped whole, its GO included.
    for (int unsigned second_go = 0; second_go <= 1; second_go++) begin
      for (int unsigned gap = 1; gap <= MaxGap; gap++) begin
        automatic int errors_before = trk_pull_errors;
        automatic int pulls_before = trk_pull_deliveries;
        automatic int gos_before = trk_go_deliveries;
        automatic int gos_expected = second_go != 0 ? 0 : 1;
        while (rsp_credits < 2) @(posedge clk);
        @(negedge clk);
        trk_load = 1'b1;
        @(negedge clk);
        trk_load = 1'b0;

        @(negedge clk);
        h2d_rsp_valid  = 1'b1;
        h2d_rsp        = '0;
        h2d_rsp.opcode = second_go != 0 ? H2dWritePull : H2dGoWritePull;
        h2d_rsp.state  = GoI;
        h2d_rsp.cqid   = {CqidTracker, (CqidWidth - 1)'(Tracker)};
        h2d_rsp.uqid   = 12'h15a;
        @(negedge clk);
        h2d_rsp_valid = 1'b0;
        repeat (gap - 1) @(negedge clk);
        h2d_rsp_valid  = 1'b1;
        h2d_rsp.opcode = second_go != 0 ? H2dGoWritePull : H2dWritePull;
        @(negedge clk);
        h2d_rsp_valid = 1'b0;
        repeat (Settle) @(posedge clk);

        if (trk_pull_errors != errors_before + 1) begin
          $display(
              "ERROR %s %0d cycles after the first pull of a write tracker: %0d ProtoPullIdle logged",
              second_go != 0 ? "GO_WritePull" : "WritePull", gap, trk_pull_errors - errors_before);
          errors++;
        end
        if (trk_pull_deliveries != pulls_before + 1) begin
          $display(
              "ERROR second pull %0d cycles after the first: %0d pulls delivered to the tracker",
              gap, trk_pull_deliveries - pulls_before);
          errors++;
        end
        if (trk_go_deliveries != gos_before + gos_expected) begin
          $display("ERROR second pull %0d cycles after the first: %0d GOs delivered, %0d expected",
                   gap, trk_go_deliveries - gos_before, gos_expected);
          errors++;
        end
      end
    end

    // GO-Err ends a DirtyEvict and a write, whether it comes as GO or as
    // GO_WritePull, so a later WritePull names an idle entry or tracker and is
    // logged ProtoPullIdle, and a later GO_WritePull is a second GO, logged
    // ProtoGoTwice. Neither is delivered, while the entry still waits for its
    // victim line and the tracker for its release.
    entry_dirty = 1'b1;
    for (int unsigned carrier = 0; carrier <= 1; carrier++) begin
      for (int unsigned second_go = 0; second_go <= 1; second_go++) begin
        for (int unsigned gap = 1; gap <= MaxGap; gap++) begin
          automatic h2d_rsp_opcode_e first = carrier != 0 ? H2dGoWritePull : H2dGo;
          automatic h2d_rsp_opcode_e second = second_go != 0 ? H2dGoWritePull : H2dWritePull;
          automatic int pull_errors_before = pull_errors;
          automatic int go_twice_before = entry_go_twice;
          automatic int deliveries_before = entry_deliveries;
          automatic int trk_errors_before = trk_pull_errors;
          automatic int trk_twice_before = trk_go_twice;
          automatic int trk_pulls_before = trk_pull_deliveries;
          automatic int trk_gos_before = trk_go_deliveries;
          automatic int trk_pulls_expected = carrier;

          // DirtyEvict entry
          while (rsp_credits < 2) @(posedge clk);
          @(negedge clk);
          entry_load = 1'b1;
          @(negedge clk);
          entry_load = 1'b0;

          @(negedge clk);
          h2d_rsp_valid  = 1'b1;
          h2d_rsp        = '0;
          h2d_rsp.opcode = first;
          h2d_rsp.state  = GoErr;
          h2d_rsp.cqid   = {CqidEvict, (CqidWidth - 1)'(Entry)};
          h2d_rsp.uqid   = 12'h2c3;
          @(negedge clk);
          h2d_rsp_valid = 1'b0;
          repeat (gap - 1) @(negedge clk);
          h2d_rsp_valid  = 1'b1;
          h2d_rsp.opcode = second;
          h2d_rsp.state  = GoI;
          @(negedge clk);
          h2d_rsp_valid = 1'b0;
          repeat (Settle) @(posedge clk);

          if (pull_errors != pull_errors_before + (1 - int'(second_go)) ||
              entry_go_twice != go_twice_before + int'(second_go)) begin
            $display(
                "ERROR %s %0d cycles after %s-Err of a DirtyEvict: %0d ProtoPullIdle and %0d ProtoGoTwice logged",
                second.name(), gap, first.name(), pull_errors - pull_errors_before,
                entry_go_twice - go_twice_before);
            errors++;
          end
          if (entry_deliveries != deliveries_before + 1) begin
            $display(
                "ERROR %s %0d cycles after %s-Err of a DirtyEvict: %0d deliveries to the entry",
                second.name(), gap, first.name(), entry_deliveries - deliveries_before);
            errors++;
          end
          @(negedge clk);
          entry_free = 1'b1;
          @(negedge clk);
          entry_free = 1'b0;

          // write tracker
          while (rsp_credits < 2) @(posedge clk);
          @(negedge clk);
          trk_load = 1'b1;
          @(negedge clk);
          trk_load = 1'b0;

          @(negedge clk);
          h2d_rsp_valid  = 1'b1;
          h2d_rsp        = '0;
          h2d_rsp.opcode = first;
          h2d_rsp.state  = GoErr;
          h2d_rsp.cqid   = {CqidTracker, (CqidWidth - 1)'(Tracker)};
          h2d_rsp.uqid   = 12'h3d4;
          @(negedge clk);
          h2d_rsp_valid = 1'b0;
          repeat (gap - 1) @(negedge clk);
          h2d_rsp_valid  = 1'b1;
          h2d_rsp.opcode = second;
          h2d_rsp.state  = GoI;
          @(negedge clk);
          h2d_rsp_valid = 1'b0;
          repeat (Settle) @(posedge clk);

          if (trk_pull_errors != trk_errors_before + (1 - int'(second_go)) ||
              trk_go_twice != trk_twice_before + int'(second_go)) begin
            $display(
                "ERROR %s %0d cycles after %s-Err of a write tracker: %0d ProtoPullIdle and %0d ProtoGoTwice logged",
                second.name(), gap, first.name(), trk_pull_errors - trk_errors_before,
                trk_go_twice - trk_twice_before);
            errors++;
          end
          if (trk_pull_deliveries != trk_pulls_before + trk_pulls_expected ||
              trk_go_deliveries != trk_gos_before + 1) begin
            $display(
                "ERROR %s %0d cycles after %s-Err of a write tracker: %0d pulls and %0d GOs delivered",
                second.name(), gap, first.name(), trk_pull_deliveries - trk_pulls_before,
                trk_go_deliveries - trk_gos_before);
            errors++;
          end
        end
      end
    end

    if (other_errors != 0) begin
      $display("ERROR %0d protocol errors of another kind or target logged", other_errors);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #40000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
