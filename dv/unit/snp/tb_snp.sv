// -----------------------------------------------------------------------------
// tb_snp.sv : snoop queue unit test with pipeline and host models
// -----------------------------------------------------------------------------
module tb_snp;
  import dh_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int Watchdog = 60000;
  localparam int OutcomeDelay = 4;
  localparam int BoundCycles = 40;

  typedef enum int {
    PhaseOrder,
    PhaseStarve,
    PhaseBound,
    PhaseDrain
  } phase_e;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic         clk;
  logic         rst_n;
  logic         h2d_req_valid;
  h2d_req_t     h2d_req;
  logic         h2d_req_credit_return;
  pipe_op_t     snp_arb_op            [NumBanks];
  logic         arb_snp_ready         [NumBanks];
  outcome_t     tag_outcome_t3        [NumBanks];
  trk_release_t mshr_rel_trk          [NumBanks];
  logic         evict_snp_data_done;
  snoop_idx_t   evict_snp_data_idx;
  logic         d2h_rsp_valid;
  d2h_rsp_t     d2h_rsp;
  logic         d2h_rsp_credit_return;

  dh_snp u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .h2d_req_valid        (h2d_req_valid),
      .h2d_req              (h2d_req),
      .h2d_req_credit_return(h2d_req_credit_return),
      .snp_arb_op           (snp_arb_op),
      .arb_snp_ready        (arb_snp_ready),
      .tag_outcome_t3       (tag_outcome_t3),
      .mshr_rel_trk         (mshr_rel_trk),
      .evict_snp_data_done  (evict_snp_data_done),
      .evict_snp_data_idx   (evict_snp_data_idx),
      .d2h_rsp_valid        (d2h_rsp_valid),
      .d2h_rsp              (d2h_rsp),
      .d2h_rsp_credit_return(d2h_rsp_credit_return)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef bit bool_t;

  typedef struct {
    line_addr_t      addr;
    h2d_snp_opcode_e opcode;
    int              arrival;
    int              eff_start;
    int              zero_credit_start;
    int              parked_cycles;
    bool_t           in_flight;
    bool_t           parked;
    int              park_cycle;
    trk_idx_t        park_trk;
    int              release_cycle;
    bool_t           answered;
    mesi_e           prior;
    mesi_e           final_state;
    logic            fwd;
    bool_t           bound_checked;
    snoop_idx_t      snp_idx;
    bool_t           data_wait;
    bool_t           responded;
  } snoop_t;

  typedef struct {
    int       due;
    host_id_t uqid;
  } pending_data_t;

  typedef struct {
    int       due;
    outcome_t outcome;
  } pending_outcome_t;

  typedef struct {
    int       due;
    trk_idx_t trk;
  } pending_release_t;

  snoop_t           snoops              [  host_id_t];
  host_id_t         line_unanswered     [line_addr_t] [$];
  host_id_t         line_unresponded    [line_addr_t] [$];
  mesi_e            line_state          [line_addr_t];
  pending_outcome_t outcome_pipe        [   NumBanks] [$];
  pending_release_t release_queue       [   NumBanks] [$];
  bit               trk_busy            [int];
  line_addr_t       addr_pool           [          $];
  pending_data_t    data_queue          [          $];
  bit               data_hold;
  bit               data_driven;
  host_id_t         data_driven_uqid;
  int               freed_count;
  int               data_sent_count;

  int               cycle;
  phase_e           phase;
  int               host_req_credits;
  int               device_rsp_credits;
  int               zero_credit_cycles;
  host_id_t         next_uqid;
  int               sent_count;
  int               answered_count;
  int               responded_count;
  int               parked_count;
  int               retry_count;
  int               max_latency;
  int               credits_after_reset;

  int               send_percent;
  int               ready_percent;
  int               park_percent;
  int               retry_percent;
  int               credit_percent;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic void make_pool(int lines, bit modified = 1'b0);
    addr_pool.delete();
    for (int i = 0; i < lines; i++) begin
      line_addr_t addr;
      addr = line_addr_t'({$urandom(), $urandom()});
      addr_pool.push_back(addr);
      if (!line_state.exists(addr)) begin
        line_state[addr] = modified ? MesiM : mesi_e'($urandom_range(3));
      end
    end
  endfunction

  // A snoop's entry, and its credit, are free once it is answered and any
  // forwarded data has left.
  function automatic void finish_snoop(host_id_t uqid);
    if (!snoops[uqid].responded || snoops[uqid].data_wait) return;
    snoops.delete(uqid);
    freed_count++;
  endfunction

  function automatic void snoop_table(input h2d_snp_opcode_e opcode, input mesi_e state,
                                      output mesi_e final_state, output logic fwd);
    fwd         = state == MesiM;
    final_state = state;
    case (opcode)
      SnpData: final_state = state == MesiI ? MesiI : MesiS;
      SnpInv:  final_state = MesiI;
      default: final_state = state inside {MesiE, MesiI} ? state : MesiS;
    endcase
  endfunction

  function automatic int pick_trk();
    int trk;
    do begin
      trk = $urandom_range(MaxTrackers - 1);
    end while (trk_busy.exists(
        trk
    ) && trk_busy[trk]);
    return trk;
  endfunction

  // ===========================================================================
  // Cycle model
  // ===========================================================================
  // Every edge settles the cycle that just ended, then drives the next one.
  bit model_reset;

  always @(posedge clk) begin
    if (model_reset) begin
      h2d_req_valid         <= 1'b0;
      d2h_rsp_credit_return <= 1'b0;
      evict_snp_data_done   <= 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        arb_snp_ready[b]  <= 1'b0;
        tag_outcome_t3[b] <= '0;
        mshr_rel_trk[b]   <= '0;
      end
    end else begin
      cycle <= cycle + 1;
      settle_cycle();
      drive_cycle();
    end
  end

  task automatic settle_cycle();
    // credits
    if (h2d_req_credit_return) begin
      host_req_credits++;
      credits_after_reset++;
      if (host_req_credits > SnoopQueueDepth) $fatal(1, "H2D Req credits above 16");
      if (credits_after_reset > SnoopQueueDepth + freed_count)
        $fatal(1, "H2D Req credit returned before its entry was answered and its data left");
    end
    if (d2h_rsp_credit_return) device_rsp_credits++;
    if (device_rsp_credits == 0) zero_credit_cycles++;

    // arrival
    if (h2d_req_valid) begin
      snoop_t s;
      s.parked_cycles     = 0;
      s.in_flight         = 1'b0;
      s.parked            = 1'b0;
      s.park_cycle        = 0;
      s.park_trk          = '0;
      s.release_cycle     = -1;
      s.answered          = 1'b0;
      s.prior             = MesiI;
      s.final_state       = MesiI;
      s.fwd               = 1'b0;
      s.snp_idx           = '0;
      s.data_wait         = 1'b0;
      s.responded         = 1'b0;
      s.addr              = h2d_req.addr;
      s.opcode            = h2d_req.opcode;
      s.arrival           = cycle;
      s.bound_checked     = phase == PhaseBound;
      s.zero_credit_start = zero_credit_cycles;
      if (snoops.exists(h2d_req.uqid)) $fatal(1, "uqid reused while live");
      if (!line_unanswered.exists(s.addr) || line_unanswered[s.addr].size() == 0) begin
        s.eff_start = cycle;
      end else begin
        s.eff_start = -1;
      end
      snoops[h2d_req.uqid] = s;
      line_unanswered[s.addr].push_back(h2d_req.uqid);
      line_unresponded[s.addr].push_back(h2d_req.uqid);
      host_req_credits--;
      sent_count++;
    end

    // outcomes driven in this cycle
    for (int b = 0; b < NumBanks; b++) begin
      if (tag_outcome_t3[b].valid) begin
        settle_outcome(tag_outcome_t3[b]);
      end
    end

    // releases driven in this cycle, matched to the snoops parked on them
    for (int b = 0; b < NumBanks; b++) begin
      if (mshr_rel_trk[b].valid) begin
        trk_busy[int'(mshr_rel_trk[b].trk)] = 1'b0;
        foreach (snoops[u]) begin
          if (snoops[u].parked && snoops[u].park_trk == mshr_rel_trk[b].trk &&
              snoops[u].release_cycle < 0) begin
            snoops[u].release_cycle = cycle;
          end
        end
      end
    end

    // a woken snoop is presented again within a few cycles
    foreach (snoops[u]) begin
      if (snoops[u].parked && snoops[u].release_cycle >= 0 && cycle - snoops[u].release_cycle > 24)
        $fatal(1, "snoop %0h not re-issued after its tracker release", u);
    end

    // issue
    for (int b = 0; b < NumBanks; b++) begin
      if (snp_arb_op[b].valid && arb_snp_ready[b]) begin
        settle_issue(b, snp_arb_op[b]);
      end
    end

    // response
    if (d2h_rsp_valid) begin
      settle_response(d2h_rsp);
    end

    // forwarded data left on D2H Data
    if (data_driven) begin
      snoops[data_driven_uqid].data_wait = 1'b0;
      data_sent_count++;
      finish_snoop(data_driven_uqid);
    end
  endtask

  task automatic settle_outcome(outcome_t outcome);
    host_id_t uqid;
    uqid = outcome.uqid;
    case (outcome.outcome)
      OutSnoopDone: begin
        host_id_t next;
        snoops[uqid].in_flight = 1'b0;
        snoops[uqid].answered  = 1'b1;
        answered_count++;
        if (outcome.fwd_data) begin
          pending_data_t data;
          data.due                = cycle + $urandom_range(3, 24);
          data.uqid               = uqid;
          snoops[uqid].data_wait  = 1'b1;
          data_queue.push_back(data);
        end
        void'(line_unanswered[snoops[uqid].addr].pop_front());
        if (line_unanswered[snoops[uqid].addr].size() != 0) begin
          next                           = line_unanswered[snoops[uqid].addr][0];
          snoops[next].eff_start         = cycle;
          snoops[next].zero_credit_start = zero_credit_cycles;
        end
      end
      OutParkTrk: begin
        snoops[uqid].in_flight  = 1'b0;
        snoops[uqid].parked     = 1'b1;
        snoops[uqid].park_cycle = cycle;
        snoops[uqid].park_trk   = outcome.trk;
        parked_count++;
      end
      default: begin
        snoops[uqid].in_flight = 1'b0;
        retry_count++;
      end
    endcase
  endtask

  task automatic settle_issue(int b, pipe_op_t op);
    host_id_t         uqid;
    pending_outcome_t pend;
    int               roll;
    uqid = op.uqid;
    if (!snoops.exists(uqid)) $fatal(1, "issue of an unknown snoop %0h", uqid);
    if (op.addr != snoops[uqid].addr || op.snp_opcode != snoops[uqid].opcode)
      $fatal(1, "issue fields differ for snoop %0h", uqid);
    if (op.src != SrcSnoop || op.kind != OpSnoop || op.groups != 2'b11)
      $fatal(1, "snoop op kind or groups wrong");
    if (op.addr[BankWidth-1:0] != BankWidth'(b)) $fatal(1, "snoop issued to the wrong bank");
    if (snoops[uqid].in_flight || snoops[uqid].answered) $fatal(1, "snoop %0h issued twice", uqid);
    if (line_unanswered[op.addr][0] != uqid)
      $fatal(1, "snoop %0h issued ahead of an older snoop to its line", uqid);
    if (snoops[uqid].parked) begin
      int released;
      released = snoops[uqid].release_cycle;
      if (released < 0 || released >= cycle)
        $fatal(1, "parked snoop %0h re-issued without its release", uqid);
      snoops[uqid].parked_cycles += released - snoops[uqid].park_cycle;
      snoops[uqid].parked        = 1'b0;
      snoops[uqid].release_cycle = -1;
    end
    snoops[uqid].in_flight = 1'b1;
    snoops[uqid].snp_idx   = op.snp_idx;

    // pipeline decision
    pend.due               = cycle + OutcomeDelay;
    pend.outcome           = '0;
    pend.outcome.valid     = 1'b1;
    pend.outcome.src       = SrcSnoop;
    pend.outcome.kind      = OpSnoop;
    pend.outcome.addr      = op.addr;
    pend.outcome.snp_idx   = op.snp_idx;
    pend.outcome.uqid      = op.uqid;
    roll                   = $urandom_range(99);
    if (roll < park_percent) begin
      int trk;
      trk                  = pick_trk();
      trk_busy[trk]        = 1'b1;
      pend.outcome.outcome = OutParkTrk;
      pend.outcome.trk     = trk_idx_t'(trk);
    end else if (roll < park_percent + retry_percent) begin
      pend.outcome.outcome = OutRetry;
    end else begin
      mesi_e final_state;
      logic  fwd;
      snoop_table(op.snp_opcode, line_state[op.addr], final_state, fwd);
      pend.outcome.outcome     = OutSnoopDone;
      pend.outcome.prior_state = line_state[op.addr];
      pend.outcome.final_state = final_state;
      pend.outcome.fwd_data    = fwd;
      snoops[uqid].prior       = line_state[op.addr];
      snoops[uqid].final_state = final_state;
      snoops[uqid].fwd         = fwd;
      line_state[op.addr]      = final_state;
    end
    outcome_pipe[b].push_back(pend);
  endtask

  task automatic settle_response(d2h_rsp_t rsp);
    snoop_t s;
    int     latency;
    if (device_rsp_credits == 0) $fatal(1, "D2H Rsp sent without a credit");
    device_rsp_credits--;
    if (!snoops.exists(rsp.uqid)) $fatal(1, "response for an unknown snoop %0h", rsp.uqid);
    s = snoops[rsp.uqid];
    if (!s.answered || s.responded) $fatal(1, "response before the snoop was answered, or twice");
    if (rsp.prior_state != s.prior || rsp.final_state != s.final_state || rsp.fwd_data != s.fwd)
      $fatal(1, "response fields differ for snoop %0h", rsp.uqid);
    if (line_unresponded[s.addr][0] != rsp.uqid)
      $fatal(1, "responses to one line out of arrival order");
    void'(line_unresponded[s.addr].pop_front());
    latency = cycle - s.eff_start - s.parked_cycles - (zero_credit_cycles - s.zero_credit_start);
    if (s.bound_checked) begin
      if (latency > max_latency) max_latency = latency;
      if (latency > BoundCycles)
        $fatal(1, "snoop %0h answered after %0d cycles", rsp.uqid, latency);
    end
    snoops[rsp.uqid].responded = 1'b1;
    responded_count++;
    finish_snoop(rsp.uqid);
  endtask

  task automatic drive_cycle();
    // host snoops
    h2d_req_valid <= 1'b0;
    if (phase != PhaseDrain && host_req_credits > 0 && $urandom_range(99) < send_percent) begin
      h2d_req_t req;
      req.addr   = addr_pool[$urandom_range(addr_pool.size()-1)];
      req.opcode = h2d_snp_opcode_e'($urandom_range(2));
      req.uqid   = next_uqid;
      next_uqid++;
      h2d_req_valid <= 1'b1;
      h2d_req       <= req;
    end

    // forwarded data, at most one line a cycle
    evict_snp_data_done <= 1'b0;
    data_driven = 1'b0;
    if (!data_hold) begin
      foreach (data_queue[k]) begin
        if (!data_driven && data_queue[k].due <= cycle + 1) begin
          data_driven      = 1'b1;
          data_driven_uqid = data_queue[k].uqid;
          evict_snp_data_done <= 1'b1;
          evict_snp_data_idx  <= snoops[data_queue[k].uqid].snp_idx;
          data_queue.delete(k);
        end
      end
    end

    // pipeline slot, outcomes and tracker releases
    for (int b = 0; b < NumBanks; b++) begin
      trk_release_t     rel;
      int               due_idx;
      pending_outcome_t pend;
      pending_release_t later;
      bit               same_cycle;
      arb_snp_ready[b]  <= $urandom_range(99) < ready_percent;
      tag_outcome_t3[b] <= '0;
      same_cycle = 1'b0;
      if (outcome_pipe[b].size() != 0 && outcome_pipe[b][0].due == cycle + 1) begin
        pend = outcome_pipe[b].pop_front();
        tag_outcome_t3[b] <= pend.outcome;
        if (pend.outcome.outcome == OutParkTrk) begin
          // a quarter of the releases land in the cycle of the park outcome
          if ($urandom_range(3) == 0) begin
            same_cycle = 1'b1;
          end else begin
            later.due = cycle + 1 + $urandom_range(1, 30);
            later.trk = pend.outcome.trk;
            release_queue[b].push_back(later);
          end
        end
      end

      rel     = '0;
      due_idx = -1;
      foreach (release_queue[b][k]) begin
        if (due_idx < 0 && release_queue[b][k].due <= cycle + 1) due_idx = k;
      end
      if (same_cycle) begin
        rel.valid = 1'b1;
        rel.trk   = pend.outcome.trk;
      end else if (due_idx >= 0) begin
        rel.valid = 1'b1;
        rel.trk   = release_queue[b][due_idx].trk;
        release_queue[b].delete(due_idx);
      end else if ($urandom_range(9) == 0) begin
        int trk;
        trk       = pick_trk();
        rel.valid = 1'b1;
        rel.trk   = trk_idx_t'(trk);
      end
      mshr_rel_trk[b] <= rel;
    end

    // D2H Rsp credits
    d2h_rsp_credit_return <= 1'b0;
    if (phase != PhaseStarve && device_rsp_credits < 64 && $urandom_range(
            99
        ) < credit_percent) begin
      d2h_rsp_credit_return <= 1'b1;
    end
  endtask

  // ===========================================================================
  // Reset and phases
  // ===========================================================================
  function automatic void clear_model();
    snoops.delete();
    line_unanswered.delete();
    line_unresponded.delete();
    for (int b = 0; b < NumBanks; b++) begin
      outcome_pipe[b].delete();
      release_queue[b].delete();
    end
    trk_busy.delete();
    data_queue.delete();
    data_driven         = 1'b0;
    freed_count         = 0;
    host_req_credits    = 0;
    device_rsp_credits  = 0;
    credits_after_reset = 0;
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    phase       = PhaseDrain;
    rst_n       = 1'b0;
    model_reset = 1'b1;
    repeat (3) @(posedge clk);
    clear_model();
    @(negedge clk);
    rst_n       = 1'b1;
    model_reset = 1'b0;
  endtask

  task automatic set_phase(phase_e next, int cycles);
    phase = next;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic check_reset_credits();
    repeat (SnoopQueueDepth + 4) @(posedge clk);
    if (credits_after_reset != SnoopQueueDepth)
      $fatal(1, "%0d H2D Req credits after reset, expected 16", credits_after_reset);
  endtask

  task automatic drain();
    int wait_cycles;
    set_phase(PhaseDrain, 0);
    credit_percent = 100;
    wait_cycles    = 0;
    while (snoops.size() != 0 || host_req_credits != SnoopQueueDepth) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) $fatal(1, "%0d snoops never answered or never freed", snoops.size());
    end
  endtask

  initial begin
    rst_n              = 1'b0;
    model_reset        = 1'b1;
    cycle              = 0;
    next_uqid          = '0;
    sent_count         = 0;
    answered_count     = 0;
    responded_count    = 0;
    parked_count       = 0;
    retry_count        = 0;
    max_latency        = 0;
    zero_credit_cycles = 0;
    data_hold          = 1'b0;
    data_driven        = 1'b0;
    data_sent_count    = 0;
    phase              = PhaseDrain;
    send_percent       = 50;
    ready_percent      = 80;
    park_percent       = 20;
    retry_percent      = 10;
    credit_percent     = 70;
    make_pool(6);
    apply_reset();
    check_reset_credits();

    // same-line ordering, parking and retries on a few lines
    set_phase(PhaseOrder, 4000);

    // D2H Rsp credit starvation fills the queue
    set_phase(PhaseStarve, 400);
    if (host_req_credits != 0) $fatal(1, "queue did not fill while D2H Rsp credits starved");

    // Forwarded data held back: every entry is answered but waits for its
    // data, so the queue fills with D2H Rsp credits to spare, and drains
    // once the data leaves.
    drain();
    make_pool(64, 1'b1);
    data_hold      = 1'b1;
    credit_percent = 100;
    set_phase(PhaseOrder, 400);
    if (host_req_credits != 0) $fatal(1, "queue did not fill while snoop data was held");
    foreach (snoops[u]) begin
      if (snoops[u].answered && !snoops[u].responded)
        $fatal(1, "snoop %0h answered but held from D2H Rsp", u);
    end
    data_hold = 1'b0;
    drain();

    // response bound on many lines
    make_pool(64);
    send_percent   = 70;
    ready_percent  = 95;
    park_percent   = 10;
    retry_percent  = 5;
    credit_percent = 100;
    set_phase(PhaseBound, 4000);

    // reset in mid-traffic, then traffic again
    apply_reset();
    check_reset_credits();
    make_pool(8);
    send_percent   = 60;
    ready_percent  = 80;
    park_percent   = 20;
    retry_percent  = 10;
    credit_percent = 70;
    set_phase(PhaseOrder, 2000);
    drain();

    $display("snoops %0d answered %0d responded %0d parked %0d retried %0d max latency %0d",
             sent_count, answered_count, responded_count, parked_count, retry_count, max_latency);
    $display("forwarded lines %0d entries freed %0d", data_sent_count, freed_count);
    if (parked_count == 0 || retry_count == 0) $fatal(1, "park or retry never exercised");
    if (data_sent_count == 0) $fatal(1, "forwarded data never exercised");
    $display("TEST PASSED snp");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
