// -----------------------------------------------------------------------------
// dh_evict_dout.sv : D2H Data channel, snoop data queue and credits
// -----------------------------------------------------------------------------
module dh_evict_dout
  import dh_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // snoop lines from the data RAM
  input evict_line_t data_evict_line_d4[NumBanks],
  input line_data_t  data_evict_data_d4[NumBanks],

  // eviction entries
  input  logic       entry_fwd_req [NumEvictEntries],
  input  host_id_t   entry_fwd_uqid[NumEvictEntries],
  input  logic       entry_wb_req  [NumEvictEntries],
  input  host_id_t   entry_wb_uqid [NumEvictEntries],
  input  logic       entry_stale   [NumEvictEntries],
  input  line_data_t entry_line    [NumEvictEntries],
  output logic       dout_fwd_grant,
  output evict_idx_t dout_fwd_idx,
  output logic       dout_wb_grant,
  output evict_idx_t dout_wb_idx,

  // write-pull slots
  input  logic       slot_send_req  [NumPullSlots],
  input  host_id_t   slot_uqid      [NumPullSlots],
  input  line_data_t slot_line      [NumPullSlots],
  input  line_strb_t slot_strb      [NumPullSlots],
  output logic       dout_slot_grant,
  output pull_idx_t  dout_slot_idx,

  // D2H Data
  output logic      d2h_data_valid,
  output d2h_data_t d2h_data,
  input  logic      d2h_data_credit_return,
  output logic      dout_snoop_queue_empty
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned QueueDepth = SnoopQueueDepth;
  localparam int unsigned QueueIdxWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCntWidth = QueueIdxWidth + 1;
  localparam int unsigned CreditMax = 64;
  localparam int unsigned CreditWidth = $clog2(CreditMax + 1);

  typedef logic [QueueIdxWidth-1:0] queue_idx_t;
  typedef logic [QueueCntWidth-1:0] queue_cnt_t;

  // ===========================================================================
  // Snoop data queue
  // ===========================================================================
  // Up to one line per bank per cycle enters, in bank order behind the tail.
  line_data_t snoop_line_q[QueueDepth];
  host_id_t   snoop_uqid_q[QueueDepth];
  queue_idx_t head_q;
  queue_idx_t tail_q;
  queue_cnt_t count_q;
  queue_cnt_t push_count;
  queue_idx_t push_slot   [  NumBanks];
  logic       push_valid  [  NumBanks];
  logic       pop;

  always_comb begin
    push_count = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      push_valid[b] = data_evict_line_d4[b].valid && data_evict_line_d4[b].kind == EvictLineSnoop;
      push_slot[b]  = tail_q + queue_idx_t'(push_count);
      push_count += queue_cnt_t'(push_valid[b]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (push_valid[b]) begin
        snoop_line_q[push_slot[b]] <= data_evict_data_d4[b];
        snoop_uqid_q[push_slot[b]] <= data_evict_line_d4[b].uqid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      tail_q  <= tail_q + queue_idx_t'(push_count);
      head_q  <= head_q + queue_idx_t'(pop);
      count_q <= count_q + push_count - queue_cnt_t'(pop);
    end
  end

  assign dout_snoop_queue_empty = count_q == '0;

  // ===========================================================================
  // Round-robin picks
  // ===========================================================================
  evict_idx_t fwd_pick;
  logic       fwd_any;
  evict_idx_t wb_pick;
  logic       wb_any;
  evict_idx_t wb_last_q;
  pull_idx_t  slot_pick;
  logic       slot_any;
  pull_idx_t  slot_last_q;

  always_comb begin
    fwd_any  = 1'b0;
    fwd_pick = '0;
    for (int e = int'(NumEvictEntries) - 1; e >= 0; e--) begin
      if (entry_fwd_req[e]) begin
        fwd_any  = 1'b1;
        fwd_pick = evict_idx_t'(e);
      end
    end

    wb_any  = 1'b0;
    wb_pick = '0;
    for (int k = int'(NumEvictEntries) - 1; k >= 0; k--) begin
      evict_idx_t e;
      e = wb_last_q + evict_idx_t'(k) + 1'b1;
      if (entry_wb_req[e]) begin
        wb_any  = 1'b1;
        wb_pick = e;
      end
    end

    slot_any  = 1'b0;
    slot_pick = '0;
    for (int k = int'(NumPullSlots) - 1; k >= 0; k--) begin
      pull_idx_t s;
      s = slot_last_q + pull_idx_t'(k) + 1'b1;
      if (slot_send_req[s]) begin
        slot_any  = 1'b1;
        slot_pick = s;
      end
    end
  end

  // ===========================================================================
  // Channel arbitration
  // ===========================================================================
  // Snoop data first: entry forwards, then the queue. Pull data alternates
  // between write-back entries and write-pull slots.
  logic      [CreditWidth-1:0] credit_q;
  logic                        credit_ok;
  logic                        pull_turn_q;
  logic                        send;
  d2h_data_t                   send_data;

  assign credit_ok = credit_q != '0;

  always_comb begin
    dout_fwd_grant    = 1'b0;
    dout_wb_grant     = 1'b0;
    dout_slot_grant   = 1'b0;
    pop               = 1'b0;
    send_data         = '0;
    send_data.byte_en = '1;
    if (credit_ok) begin
      if (fwd_any) begin
        dout_fwd_grant = 1'b1;
        send_data.uqid = entry_fwd_uqid[fwd_pick];
        send_data.data = entry_line[fwd_pick];
      end else if (count_q != '0) begin
        pop            = 1'b1;
        send_data.uqid = snoop_uqid_q[head_q];
        send_data.data = snoop_line_q[head_q];
      end else if (wb_any && (!slot_any || !pull_turn_q)) begin
        dout_wb_grant   = 1'b1;
        send_data.uqid  = entry_wb_uqid[wb_pick];
        send_data.data  = entry_line[wb_pick];
        send_data.stale = entry_stale[wb_pick];
      end else if (slot_any) begin
        dout_slot_grant   = 1'b1;
        send_data.uqid    = slot_uqid[slot_pick];
        send_data.data    = slot_line[slot_pick];
        send_data.byte_en = slot_strb[slot_pick];
      end
    end
    send = dout_fwd_grant || pop || dout_wb_grant || dout_slot_grant;
  end

  assign dout_fwd_idx  = fwd_pick;
  assign dout_wb_idx   = wb_pick;
  assign dout_slot_idx = slot_pick;

  d2h_data_t data_q;
  logic      valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q    <= '0;
      valid_q     <= 1'b0;
      pull_turn_q <= 1'b0;
      wb_last_q   <= '0;
      slot_last_q <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(d2h_data_credit_return) - CreditWidth'(send);
      valid_q  <= send;
      if (dout_wb_grant) begin
        pull_turn_q <= 1'b1;
        wb_last_q   <= wb_pick;
      end
      if (dout_slot_grant) begin
        pull_turn_q <= 1'b0;
        slot_last_q <= slot_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      data_q <= send_data;
    end
  end

  assign d2h_data_valid = valid_q;
  assign d2h_data       = data_q;

endmodule
