// -----------------------------------------------------------------------------
// tb_mshr_directed.sv : directed tracker cases at the queue limits
// -----------------------------------------------------------------------------
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module tb_mshr_directed #(
    // 0: release queue depth, 1: re-issued write against its queued wake,
    // 2: parked snoop on a reused tracker index, 3: snoop parked on a held
    // read after F1, 4: snoop parked ahead of a member wake
    parameter int unsigned CaseIndex = 0
);

  import dh_pkg::*;

  localparam int unsigned NumTrackers = DefaultTrackers;
  localparam int unsigned NumPorts = DefaultPorts;
  localparam int unsigned SetWidth = $clog2(sets_per_bank(DefaultCapacityKib));
  localparam int unsigned ReleaseDepth = 8;
  localparam longint WatchdogLimit = 20000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cyc;
  int     failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogLimit) begin
      $fatal(1, "tb_mshr_directed: watchdog expired at cycle %0d", cyc);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  pipe_op_t       arb_tag_op_i           [  NumBanks];
  trk_lookup_t    mshr_tag_lookup_t2     [  NumBanks];
  trk_offer2_t    mshr_tag_offer         [  NumBanks];
  trk_alloc_t     tag_mshr_alloc_t3      [  NumBanks];
  outcome_t       tag_outcome_t3         [  NumBanks];
  trk_go_t        h2drx_mshr_go;
  trk_data_t      h2drx_mshr_data;
  line_data_t     h2drx_mshr_data_line;
  evict_rsp_t     h2drx_evict_rsp;
  trk_status_t    mshr_h2drx_status      [NumTrackers];
  trk_merge_t     tag_mshr_merge_t3      [  NumBanks];
  trk_member_t    mshr_tag_member_t2     [  NumBanks];
  merge_wake_t    mshr_port_merge_wake;
  merge_back_t    port_mshr_back         [  NumPorts];
  logic           mshr_d2h_req_valid     [  NumBanks];
  d2h_req_t       mshr_d2h_req           [  NumBanks];
  logic           d2h_mshr_req_ready     [  NumBanks];
  logic           mshr_arb_fill_req      [  NumBanks];
  logic           mshr_arb_fill_group    [  NumBanks];
  logic           arb_mshr_fill_grant    [  NumBanks];
  fill_write_t    mshr_data_fill_f2      [  NumBanks];
  line_data_t     mshr_data_fill_line_f2 [  NumBanks];
  fill_state_t    mshr_tag_fill_f2       [  NumBanks];
  trk_wake_t      mshr_port_wake;
  port_cpl_t      mshr_port_cpl;
  line_data_t     mshr_port_cpl_line;
  port_credit_t   port_mshr_cpl_credit   [  NumPorts];
  trk_release_t   mshr_rel_trk           [  NumBanks];
  credit_return_t mshr_arb_credit        [NumBanks+1];
  pull_done_t     evict_mshr_pull_done;
  pull_done_t     mshr_evict_pull_cancel;
  logic           mshr_csr_trk_live      [NumTrackers];
  logic           mshr_csr_flush_done;

  dh_mshr u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_tag_op_i          (arb_tag_op_i),
      .mshr_tag_lookup_t2    (mshr_tag_lookup_t2),
      .mshr_tag_offer        (mshr_tag_offer),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .tag_outcome_t3        (tag_outcome_t3),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .tag_mshr_merge_t3     (tag_mshr_merge_t3),
      .mshr_tag_member_t2    (mshr_tag_member_t2),
      .mshr_port_merge_wake  (mshr_port_merge_wake),
      .port_mshr_back        (port_mshr_back),
      .mshr_d2h_req_valid    (mshr_d2h_req_valid),
      .mshr_d2h_req          (mshr_d2h_req),
      .d2h_mshr_req_ready    (d2h_mshr_req_ready),
      .mshr_arb_fill_req     (mshr_arb_fill_req),
      .mshr_arb_fill_group   (mshr_arb_fill_group),
      .arb_mshr_fill_grant   (arb_mshr_fill_grant),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .mshr_tag_fill_f2      (mshr_tag_fill_f2),
      .mshr_port_wake        (mshr_port_wake),
      .mshr_port_cpl         (mshr_port_cpl),
      .mshr_port_cpl_line    (mshr_port_cpl_line),
      .port_mshr_cpl_credit  (port_mshr_cpl_credit),
      .mshr_rel_trk          (mshr_rel_trk),
      .mshr_arb_credit       (mshr_arb_credit),
      .evict_mshr_pull_done  (evict_mshr_pull_done),
      .mshr_evict_pull_cancel(mshr_evict_pull_cancel),
      .mshr_csr_trk_live     (mshr_csr_trk_live),
      .mshr_csr_flush_done   (mshr_csr_flush_done)
  );

  // ===========================================================================
  // Planned inputs, applied at the falling edge of their cycle
  // ===========================================================================
  // An allocation planned with take_offer takes the bank's offer of that
  // cycle and records the index under its tag.
  typedef struct {
    trk_alloc_t alloc;
    bit         take_offer;
    int         tag;
  } alloc_plan_t;

  typedef struct {
    int         bank;
    trk_merge_t merge;
  } merge_plan_t;

  pipe_op_t    plan_op      [longint][$];
  alloc_plan_t plan_alloc   [longint][$];
  outcome_t    plan_outcome [longint][$];
  merge_plan_t plan_merge   [longint][$];
  trk_go_t     plan_go      [longint];
  trk_data_t   plan_data    [longint];
  pull_done_t  plan_pull    [longint];
  trk_idx_t    trk_of       [int];
  bit          grant_enable;

  // Decisions planned for T2 reach the unit as T3 records one cycle later
  trk_alloc_t  alloc_next   [NumBanks];
  trk_merge_t  merge_next   [NumBanks];

  initial begin
    for (int b = 0; b < NumBanks; b++) begin
      alloc_next[b] = '0;
      merge_next[b] = '0;
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      arb_mshr_fill_grant[b] = grant_enable && mshr_arb_fill_req[b];
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      arb_tag_op_i[b]       = '0;
      tag_mshr_alloc_t3[b]  = alloc_next[b];
      tag_outcome_t3[b]     = '0;
      tag_mshr_merge_t3[b]  = merge_next[b];
      alloc_next[b]         = '0;
      merge_next[b]         = '0;
      d2h_mshr_req_ready[b] = 1'b1;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_mshr_back[p]      = '0;
      // Every port keeps the tracker side full of general credits
      port_mshr_cpl_credit[p]       = '0;
      port_mshr_cpl_credit[p].grant = rst_n &&
          (u_mshr.u_fill.credit_count_q[p] < cpl_credit_count_t'(CplCreditMax));
    end
    h2drx_mshr_go        = '0;
    h2drx_mshr_data      = '0;
    h2drx_mshr_data_line = {16{32'hC0DE_0000 + 32'(cyc)}};
    evict_mshr_pull_done = '0;
    h2drx_evict_rsp      = '0;
    if (rst_n) begin
      if (plan_op.exists(cyc)) begin
        foreach (plan_op[cyc][k]) begin
          arb_tag_op_i[addr_bank(plan_op[cyc][k].addr)] = plan_op[cyc][k];
        end
      end
      if (plan_alloc.exists(cyc)) begin
        foreach (plan_alloc[cyc][k]) begin
          alloc_plan_t a;
          int          b;
          a = plan_alloc[cyc][k];
          b = addr_bank(a.alloc.addr);
          if (a.take_offer) begin
            trk_offer_t offer;
            offer = mshr_tag_offer[b].cand[0];
            if (tag_mshr_alloc_t3[b].valid && tag_mshr_alloc_t3[b].trk == offer.trk) begin
              offer = mshr_tag_offer[b].cand[1];
            end
            if (!offer.valid) begin
              fail($sformatf("no offer in bank %0d at cycle %0d", b, cyc));
            end
            a.alloc.trk = offer.trk;
            trk_of[a.tag] = a.alloc.trk;
          end else begin
            a.alloc.trk = trk_of[a.tag];
          end
          alloc_next[b] = a.alloc;
        end
      end
      if (plan_outcome.exists(cyc)) begin
        foreach (plan_outcome[cyc][k]) begin
          tag_outcome_t3[addr_bank(plan_outcome[cyc][k].addr)] = plan_outcome[cyc][k];
        end
      end
      if (plan_merge.exists(cyc)) begin
        foreach (plan_merge[cyc][k]) begin
          merge_next[plan_merge[cyc][k].bank] = plan_merge[cyc][k].merge;
        end
      end
      if (plan_go.exists(cyc)) h2drx_mshr_go = plan_go[cyc];
      if (plan_data.exists(cyc)) h2drx_mshr_data = plan_data[cyc];
      if (plan_pull.exists(cyc)) evict_mshr_pull_done = plan_pull[cyc];
    end
  end

  function automatic int addr_bank(line_addr_t addr);
    return int'(addr[BankWidth-1:0]);
  endfunction

  function automatic line_addr_t line_of(int bank, int set, int tag);
    line_addr_t addr;
    addr = '0;
    addr[BankWidth-1:0] = BankWidth'(bank);
    addr[BankWidth+:SetWidth] = SetWidth'(set);
    addr[BankWidth+SetWidth+:8] = 8'(tag);
    return addr;
  endfunction

  task automatic fail(string text);
    $display("tb_mshr_directed: FAIL at cycle %0d: %s", cyc, text);
    failures++;
  endtask

  // ===========================================================================
  // Request helpers
  // ===========================================================================
  // A port request on every way group, as the request stage presents it
  function automatic pipe_op_t port_op(op_kind_e kind, line_addr_t addr, int port, int slot);
    pipe_op_t op;
    op        = '0;
    op.valid  = 1'b1;
    op.src    = SrcPort;
    op.kind   = kind;
    op.addr   = addr;
    op.port   = port_idx_t'(port);
    op.slot   = port_slot_t'(slot);
    op.groups = '1;
    return op;
  endfunction

  // A new request of port `port` at I in cycle `at`, allocated at T2
  task automatic plan_new(longint at, int tag, line_addr_t addr, trk_kind_e kind, op_kind_e primary,
                          int port, int slot);
    pipe_op_t    op;
    alloc_plan_t a;
    op        = port_op(primary, addr, port, slot);
    op.alloc  = 1'b1;
    op.credit = 1'b1;
    plan_op[at].push_back(op);
    a.alloc              = '0;
    a.alloc.valid        = 1'b1;
    a.alloc.kind         = kind;
    a.alloc.addr         = addr;
    a.alloc.way          = way_idx_t'(tag);
    a.alloc.cacheable    = 1'b1;
    a.alloc.primary_kind = primary;
    a.alloc.port         = port_idx_t'(port);
    a.alloc.slot         = port_slot_t'(slot);
    a.take_offer         = 1'b1;
    a.tag                = tag;
    plan_alloc[at+2].push_back(a);
  endtask

  // Replay of the primary of tracker `tag` at I in cycle `at`, done at T3
  task automatic plan_replay(longint at, int tag, line_addr_t addr, op_kind_e primary, int port,
                             int slot);
    pipe_op_t op;
    outcome_t out;
    op        = port_op(primary, addr, port, slot);
    op.replay = 1'b1;
    op.trk    = trk_of[tag];
    plan_op[at].push_back(op);
    out         = '0;
    out.valid   = 1'b1;
    out.src     = SrcPort;
    out.kind    = primary;
    out.outcome = OutDone;
    out.port    = port_idx_t'(port);
    out.slot    = port_slot_t'(slot);
    out.addr    = addr;
    out.trk     = trk_of[tag];
    out.hit     = 1'b1;
    plan_outcome[at+3].push_back(out);
  endtask

  // Request of port `port` merged into tracker `tag` at T2 in cycle `at`
  task automatic plan_merge_into(longint at, int tag, int bank, int port);
    merge_plan_t m;
    m.bank        = bank;
    m.merge.valid = 1'b1;
    m.merge.trk   = trk_of[tag];
    m.merge.port  = port_idx_t'(port);
    plan_merge[at].push_back(m);
  endtask

  task automatic plan_host_go(longint at, int tag, go_state_e state);
    plan_go[at] = '{valid: 1'b1, trk: trk_of[tag], state: state};
  endtask

  task automatic plan_host_data(longint at, int tag);
    plan_data[at] = '{valid: 1'b1, trk: trk_of[tag]};
  endtask

  task automatic wait_until(longint at);
    while (cyc < at) @(posedge clk);
  endtask

  // The grant is changed at the falling edge, away from the sampling edge
  task automatic set_grant(bit enable);
    @(negedge clk);
    grant_enable = enable;
  endtask

  // ===========================================================================
  // Release queue depth
  // ===========================================================================
  // The fill lane admits a bank while its release queue holds three or fewer,
  // which lets the queue fill to its depth but no further. Eight write replays
  // of bank 0 and eight read fills of bank 0 in the same cycles push two
  // releases per cycle against one send.
  int release_max;

  always @(posedge clk) begin
    if (rst_n && int'(u_mshr.release_count[0]) > release_max) begin
      release_max = int'(u_mshr.release_count[0]);
    end
  end

  task automatic case_release_depth();
    longint start;
    longint grant_at;
    $display("tb_mshr_directed: case release_depth");
    grant_enable = 1'b1;
    start = cyc + 2;

    // Write primaries in RdOwn trackers, filled into replay
    for (int i = 0; i < 8; i++) begin
      plan_new(start + longint'(i), 100 + i, line_of(0, i, 1), TrkRdOwn, OpWrite, i, 0);
    end
    wait_until(start + 12);
    for (int i = 0; i < 8; i++) begin
      plan_host_go(cyc + 1 + 2 * i, 100 + i, GoE);
      plan_host_data(cyc + 2 + 2 * i, 100 + i);
    end
    wait_until(cyc + 40);
    for (int i = 0; i < 8; i++) begin
      if (u_mshr.u_table.state_q[trk_of[100+i]] != dh_mshr_pkg::TrkReplay) begin
        fail($sformatf("write tracker %0d not waiting for its replay", trk_of[100+i]));
      end
    end

    // Read primaries queued for the fill lane while it is not granted
    start = cyc + 1;
    for (int i = 0; i < 8; i++) begin
      plan_new(start + longint'(i), 200 + i, line_of(0, 8 + i, 2), TrkRdShared, OpRead, i, 1);
    end
    wait_until(start + 12);
    set_grant(1'b0);
    for (int i = 0; i < 8; i++) begin
      plan_host_go(cyc + 1 + 2 * i, 200 + i, GoS);
      plan_host_data(cyc + 2 + 2 * i, 200 + i);
    end
    wait_until(cyc + 24);

    // Grant from grant_at: fills reach F2 from grant_at + 3 and the replay
    // frees leave T4 in the same cycles
    grant_at = cyc + 6;
    for (int i = 0; i < 8; i++) begin
      plan_replay(grant_at + longint'(i), 100 + i, line_of(0, i, 1), OpWrite, i, 0);
    end
    wait_until(grant_at);
    set_grant(1'b1);
    wait_until(grant_at + 30);
    $display("tb_mshr_directed: bank 0 release queue peaked at %0d of %0d", release_max,
             ReleaseDepth);
    if (release_max > int'(ReleaseDepth)) begin
      fail($sformatf(
           "release queue of bank 0 reached %0d, expected at most %0d", release_max, ReleaseDepth));
    end
  endtask

  // ===========================================================================
  // Re-issued write against its queued merge wake
  // ===========================================================================
  // An RdOwn tracker of a write with a merged read is answered GO-I. Its F2
  // queues the retry wake of the merged read and keeps the merge list until
  // that wake leaves, while the write is re-issued on the same tracker. With
  // about forty merge wakes queued ahead and a host that answers the
  // re-issued write after twenty cycles, the write completes first.
  // The tracker must not be freed while its wake is still queued.
  localparam int unsigned Backlog = 64;
  localparam int Reissued = 300;

  always @(posedge clk) begin
    if (rst_n && u_mshr.fill_free_f2.valid &&
        u_mshr.u_table.hold_q[u_mshr.fill_free_f2.trk[6:0]]) begin
      fail($sformatf(
           "tracker %0d freed at F2 with its merge wake still queued", u_mshr.fill_free_f2.trk));
    end
  end

  task automatic case_reissue_wake();
    longint start;
    longint replay_at;
    trk_idx_t reissued;
    $display("tb_mshr_directed: case reissue_wake");
    grant_enable = 1'b1;
    start = cyc + 2;

    // Write primaries with a merged read, sixteen per bank, and the RdOwn that
    // will be answered GO-I
    for (int i = 0; i < int'(Backlog); i++) begin
      plan_new(start + longint'(i) / 4, 400 + i, line_of(i % 4, i / 4, 3), TrkRdOwn, OpWrite, 0,
               i % 32);
    end
    plan_new(start + 16, Reissued, line_of(0, 40, 4), TrkRdOwn, OpWrite, 2, 0);
    wait_until(start + 20);
    for (int i = 0; i < int'(Backlog); i++) begin
      plan_merge_into(cyc + 2 + longint'(i) / 4, 400 + i, i % 4, 1);
    end
    plan_merge_into(cyc + 18, Reissued, 0, 3);
    wait_until(cyc + 20);
    for (int i = 0; i < int'(Backlog); i++) begin
      plan_host_go(cyc + 2 + longint'(i), 400 + i, GoE);
      plan_host_data(cyc + 2 + longint'(i), 400 + i);
    end
    wait_until(cyc + 100);
    for (int i = 0; i < int'(Backlog); i++) begin
      if (u_mshr.u_table.state_q[trk_of[400+i]] != dh_mshr_pkg::TrkReplay ||
          u_mshr.u_table.merged_q[trk_of[400+i]] == '0) begin
        fail($sformatf("tracker %0d not waiting for its replay with a merged read", trk_of[400+i]));
      end
    end

    // Sixty-four primary replays, four per cycle, each queueing a merge wake,
    // and the GO-I of the RdOwn so that its F2 comes right behind them
    replay_at = cyc + 2;
    for (int i = 0; i < int'(Backlog); i++) begin
      plan_replay(replay_at + longint'(i) / 4, 400 + i, line_of(i % 4, i / 4, 3), OpWrite, 0,
                  i % 32);
    end
    plan_host_go(replay_at + 16, Reissued, GoI);
    plan_host_data(replay_at + 16, Reissued);
    reissued = trk_of[Reissued];
    while (!(u_mshr.fill_table_f2.valid && u_mshr.fill_table_f2.trk == reissued)) begin
      @(posedge clk);
    end
    $display("tb_mshr_directed: F2 of tracker %0d at cycle %0d, %0d merge wakes queued", reissued,
             cyc, u_mshr.u_table.wake_count);

    // The port re-presents the write four cycles after F2 as WrInv on the
    // same tracker, and the host answers GO-I with the pull done 20 cycles
    // after the allocation
    begin
      pipe_op_t    op;
      alloc_plan_t a;
      op        = port_op(OpWrite, line_of(0, 40, 4), 2, 0);
      op.replay = 1'b1;
      op.trk    = reissued;
      plan_op[cyc+4].push_back(op);
      a.alloc              = '0;
      a.alloc.valid        = 1'b1;
      a.alloc.kind         = TrkWrInv;
      a.alloc.addr         = line_of(0, 40, 4);
      a.alloc.primary_kind = OpWrite;
      a.alloc.port         = port_idx_t'(2);
      a.alloc.pull_valid   = 1'b1;
      a.take_offer         = 1'b0;
      a.tag                = Reissued;
      plan_alloc[cyc+6].push_back(a);
      plan_host_go(cyc + 26, Reissued, GoI);
      plan_pull[cyc+26] = '{valid: 1'b1, trk: reissued};
    end
    wait_until(cyc + 100);

    // Held past its F2, the tracker settles and frees once the wake has left
    if (u_mshr.u_table.state_q[reissued[6:0]] != dh_mshr_pkg::TrkIdle ||
        u_mshr.u_table.hold_q[reissued[6:0]]) begin
      fail($sformatf("tracker %0d not freed after its merge wake left", reissued));
    end
  endtask

  // ===========================================================================
  // Parked snoop on a reused tracker index
  // ===========================================================================
  // Tracker X is filled through the urgent entry while its own entry is still
  // deep in the bank 0 fill queue. X is freed at F2 and allocated again as X'
  // on another line of bank 0. A snoop parked on X' must see its F2 within the
  // 24 cycles given in the Fill lane section of the architecture.
  localparam int unsigned ParkedBound = 24;
  localparam int unsigned Backlog2 = 100;
  localparam int First = 700;
  localparam int Filler = 800;

  task automatic plan_snoop_park(longint at, line_addr_t addr, trk_idx_t trk);
    pipe_op_t op;
    outcome_t out;
    op          = '0;
    op.valid    = 1'b1;
    op.src      = SrcSnoop;
    op.kind     = OpSnoop;
    op.addr     = addr;
    op.groups   = '1;
    plan_op[at].push_back(op);
    out         = '0;
    out.valid   = 1'b1;
    out.src     = SrcSnoop;
    out.kind    = OpSnoop;
    out.outcome = OutParkTrk;
    out.addr    = addr;
    out.trk     = trk;
    plan_outcome[at+3].push_back(out);
  endtask

  task automatic case_parked_reuse();
    longint   start;
    longint   parked_at;
    longint   filled_at;
    trk_idx_t first;
    int       reuse;
    int       count;

    $display("tb_mshr_directed: case parked_reuse");
    set_grant(1'b0);
    start = cyc + 2;

    // A long fill queue in bank 0 with X at its tail, built with the lane idle
    for (int i = 0; i < int'(Backlog2); i++) begin
      plan_new(start + longint'(i), 600 + i, line_of(0, i % 64, 1 + i / 64), TrkRdShared, OpRead, 0,
               i % 32);
    end
    plan_new(start + longint'(Backlog2), First, line_of(0, 50, 7), TrkRdShared, OpRead, 1, 0);
    wait_until(start + longint'(Backlog2) + 4);
    for (int i = 0; i < int'(Backlog2); i++) begin
      plan_host_go(cyc + 1 + longint'(i), 600 + i, GoS);
      plan_host_data(cyc + 1 + longint'(i), 600 + i);
    end
    plan_host_go(cyc + 1 + longint'(Backlog2), First, GoS);
    plan_host_data(cyc + 1 + longint'(Backlog2), First);
    wait_until(cyc + longint'(Backlog2) + 4);
    first = trk_of[First];

    // Park a snoop on X and open the lane, so X goes ahead as urgent
    plan_snoop_park(cyc + 2, line_of(0, 50, 7), first);
    set_grant(1'b1);
    while (u_mshr.u_table.state_q[first[6:0]] != dh_mshr_pkg::TrkIdle) @(posedge clk);
    $display("tb_mshr_directed: tracker %0d freed at cycle %0d, %0d fills queued in bank 0", first,
             cyc, u_mshr.u_fill.fill_count[0]);

    // New reads in bank 0 until X is offered again
    reuse = -1;
    count = 0;
    while (reuse < 0 && count < 120) begin
      plan_new(cyc + 1, Filler + count, line_of(0, count % 64, 20 + count / 64), TrkRdShared,
               OpRead, 2, count % 32);
      count++;
      @(posedge clk);
      for (int k = 0; k < count; k++) begin
        if (trk_of.exists(Filler + k) && trk_of[Filler+k] == first) reuse = Filler + k;
      end
    end
    if (reuse < 0) begin
      fail("tracker index not reused");
      return;
    end
    $display(
        "tb_mshr_directed: tracker %0d reused at cycle %0d, %0d fills queued in bank 0, skip %0b",
        first, cyc, u_mshr.u_fill.fill_count[0], u_mshr.u_fill.skip_q[first[6:0]]);

    // X' gets its GO and data, then a snoop parks on it
    plan_host_go(cyc + 2, reuse, GoS);
    plan_host_data(cyc + 2, reuse);
    plan_snoop_park(cyc + 4, line_of(0, (reuse - Filler) % 64, 20 + (reuse - Filler) / 64), first);
    while (!u_mshr.table_parked_fill[first[6:0]]) @(posedge clk);
    parked_at = cyc;
    while (!(u_mshr.fill_table_f2.valid && u_mshr.fill_table_f2.trk == first) &&
           cyc < parked_at + 400) begin
      @(posedge clk);
    end
    filled_at = cyc;
    $display("tb_mshr_directed: parked tracker %0d reached F2 %0d cycles after it was parked",
             first, filled_at - parked_at);
    if (filled_at - parked_at > longint'(ParkedBound)) begin
      fail($sformatf(
           "parked tracker %0d waited %0d cycles for its F2, bound %0d",
           first,
           filled_at - parked_at,
           ParkedBound
           ));
    end
  endtask

  // ===========================================================================
  // Snoops parked after the decision to hold a tracker
  // ===========================================================================
  // A snoop answer must not wait for a replay that the tracker does not need
  // before the snoop. The release broadcast that wakes the snoop must follow
  // its park within SnoopReleaseBound cycles, while the replays are held back
  // far longer.
  localparam int unsigned SnoopReleaseBound = 14;
  localparam int unsigned LateReplay = 80;

  task automatic plan_snoop_outcome(longint at, line_addr_t addr, trk_idx_t trk);
    outcome_t out;
    out         = '0;
    out.valid   = 1'b1;
    out.src     = SrcSnoop;
    out.kind    = OpSnoop;
    out.outcome = OutParkTrk;
    out.addr    = addr;
    out.trk     = trk;
    plan_outcome[at].push_back(out);
  endtask

  // An RdShared primary with a merged read is held at F2 for its replay. A
  // snoop parks in the cycle after F1, or some cycles after F2. The tracker
  // must settle without the primary's replay, leave the line pending for it,
  // and release the line for the snoop.
  task automatic case_snoop_held_read();
    $display("tb_mshr_directed: case snoop_held_read");
    grant_enable = 1'b1;
    for (int variant = 0; variant < 3; variant++) begin
      int         tag;
      line_addr_t line;
      trk_idx_t   trk;
      longint     parked;
      longint     took;
      bit         cleared;
      tag  = 900 + variant;
      line = line_of(variant, 10 + variant, 9);
      plan_new(cyc + 2, tag, line, TrkRdShared, OpRead, 0, variant);
      wait_until(cyc + 6);
      plan_merge_into(cyc + 2, tag, variant, 1);
      wait_until(cyc + 6);
      trk = trk_of[tag];
      plan_host_go(cyc + 2, tag, GoS);
      plan_host_data(cyc + 2, tag);
      while (!(u_mshr.u_fill.f1_q.valid && u_mshr.u_fill.f1_q.trk == trk)) @(posedge clk);
      // variant 0: T3 park in the F2 cycle, 1: a cycle later, 2: ten cycles later
      parked = cyc + (variant == 2 ? 11 : longint'(variant) + 1);
      plan_snoop_outcome(parked, line, trk);
      plan_replay(parked + longint'(LateReplay), tag, line, OpRead, 0, variant);
      cleared = 1'b0;
      while (!(mshr_rel_trk[variant].valid && mshr_rel_trk[variant].trk == trk) &&
             cyc < parked + longint'(LateReplay) + 60) begin
        @(posedge clk);
        if (mshr_tag_fill_f2[variant].valid && mshr_tag_fill_f2[variant].pending_only &&
            !mshr_tag_fill_f2[variant].keep && !mshr_tag_fill_f2[variant].kept &&
            cyc < parked + longint'(LateReplay)) begin
          cleared = 1'b1;
        end
      end
      took = cyc - parked;
      $display("tb_mshr_directed: variant %0d, tracker %0d released %0d cycles after the park",
               variant, trk, took);
      if (took > longint'(SnoopReleaseBound)) begin
        fail($sformatf(
             "variant %0d: snoop parked on tracker %0d waited %0d cycles for the release",
             variant,
             trk,
             took
             ));
      end
      if (cleared) begin
        fail($sformatf(
             "variant %0d: line of tracker %0d neither pending nor kept before its read came back",
             variant,
             trk
             ));
      end
      wait_until(parked + longint'(LateReplay) + 10);
    end
  endtask

  // An RdOwn tracker of a write has a merged read. The write is performed
  // and a snoop parks before the merged read is woken. The merged read must
  // go back to its port as new and the tracker settle without its replay.
  task automatic case_snoop_member_wake();
    $display("tb_mshr_directed: case snoop_member_wake");
    grant_enable = 1'b1;
    for (int variant = 0; variant < 2; variant++) begin
      int         tag;
      line_addr_t line;
      trk_idx_t   trk;
      longint     replay_at;
      longint     parked;
      longint     took;
      bit         sent_back;
      tag  = 950 + variant;
      line = line_of(variant + 2, 20 + variant, 11);
      plan_new(cyc + 2, tag, line, TrkRdOwn, OpWrite, 2, variant);
      wait_until(cyc + 6);
      plan_merge_into(cyc + 2, tag, variant + 2, 3);
      wait_until(cyc + 6);
      trk = trk_of[tag];
      plan_host_go(cyc + 2, tag, GoE);
      plan_host_data(cyc + 2, tag);
      while (u_mshr.u_table.state_q[trk[6:0]] != dh_mshr_pkg::TrkReplay) @(posedge clk);
      // The write passes T3 at replay_at + 3; the snoop parks a cycle or two later
      replay_at = cyc + 4;
      plan_replay(replay_at, tag, line, OpWrite, 2, variant);
      parked = replay_at + 4 + longint'(variant);
      plan_snoop_outcome(parked, line, trk);
      sent_back = 1'b0;
      while (!(mshr_rel_trk[variant+2].valid && mshr_rel_trk[variant+2].trk == trk) &&
             cyc < parked + longint'(LateReplay)) begin
        @(posedge clk);
        if (mshr_port_merge_wake.valid && mshr_port_merge_wake.trk == trk) begin
          sent_back = mshr_port_merge_wake.retry;
        end
      end
      took = cyc - parked;
      $display("tb_mshr_directed: variant %0d, tracker %0d released %0d cycles after the park",
               variant, trk, took);
      if (!sent_back) begin
        fail($sformatf(
             "variant %0d: merged read of tracker %0d woken with a snoop parked", variant, trk));
      end
      if (took > longint'(SnoopReleaseBound)) begin
        fail($sformatf(
             "variant %0d: snoop parked on tracker %0d waited %0d cycles for the release",
             variant,
             trk,
             took
             ));
      end
      wait_until(cyc + 20);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rst_n        = 1'b0;
    cyc          = 0;
    failures     = 0;
    release_max  = 0;
    grant_enable = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (CaseIndex == 0) case_release_depth();
    else if (CaseIndex == 1) case_reissue_wake();
    else if (CaseIndex == 2) case_parked_reuse();
    else if (CaseIndex == 3) case_snoop_held_read();
    else case_snoop_member_wake();

    if (failures == 0) begin
      $display("TEST PASSED mshr_directed");
    end else begin
      $display("TEST FAILED mshr_directed: %0d failures", failures);
    end
    $finish;
  end

endmodule
