// -----------------------------------------------------------------------------
// dh_evict_dout.sv : D2H Data channel, snoop data entries and credits
// -----------------------------------------------------------------------------
module dh_evict_dout
  import dh_pkg::*;
#(
    localparam int unsigned BufferIdxWidth = EvictIdxWidth + 2
) (
    input logic clk,
    input logic rst_n,

    // snoop outcomes and lines
    // Only the snoop fields of the outcome are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input outcome_t    tag_outcome_t3    [NumBanks],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        snoop_fwd_t3      [NumBanks],
    input evict_line_t data_evict_line_d4[NumBanks],
    output snoop_idx_t snoop_line_idx    [NumBanks],

    // eviction entries
    input  logic                 entry_fwd_req  [NumEvictEntries],
    input  host_id_t             entry_fwd_uqid [NumEvictEntries],
    input  snoop_idx_t           entry_fwd_snoop[NumEvictEntries],
    input  logic                 entry_wb_req   [NumEvictEntries],
    input  host_id_t             entry_wb_uqid  [NumEvictEntries],
    input  logic                 entry_stale    [NumEvictEntries],
    input  logic [BankWidth-1:0] entry_bank     [NumEvictEntries],
    output logic                 dout_fwd_grant,
    output evict_idx_t           dout_fwd_idx,
    output logic                 dout_wb_grant,
    output evict_idx_t           dout_wb_idx,

    // write-pull slots
    input  logic                 slot_send_req[NumPullSlots],
    input  host_id_t             slot_uqid    [NumPullSlots],
    input  logic [BankWidth-1:0] slot_bank    [NumPullSlots],
    output logic                 dout_slot_grant,
    output pull_idx_t            dout_slot_idx,
    output logic                 dout_slot_sent,
    output pull_idx_t            dout_slot_sent_idx,

    // line store
    output logic                      store_read_valid,
    output logic [BufferIdxWidth-1:0] store_read_idx,
    output logic [     BankWidth-1:0] store_read_bank,
    input  line_data_t                store_read_line,
    input  line_strb_t                store_read_strb,

    // D2H Data and the snoop queue
    output logic       d2h_data_valid,
    output d2h_data_t  d2h_data,
    input  logic       d2h_data_credit_return,
    output logic       evict_snp_data_done,
    output snoop_idx_t evict_snp_data_idx,
    output logic       dout_snoop_data_empty
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NumSnoopEntries = SnoopQueueDepth;
  localparam int unsigned IndexQueueDepth = 4;
  localparam int unsigned IndexCountWidth = $clog2(IndexQueueDepth + 1);
  localparam int unsigned CreditMax = 64;
  localparam int unsigned CreditWidth = $clog2(CreditMax + 1);

  typedef logic [BufferIdxWidth-1:0] buffer_idx_t;

  typedef enum logic [1:0] {
    SendFwd   = 2'd0,
    SendSnoop = 2'd1,
    SendWb    = 2'd2,
    SendSlot  = 2'd3
  } send_kind_e;

  // ===========================================================================
  // Snoop queue index of each forwarded line
  // ===========================================================================
  // A snoop that forwards from the cache reports its queue index at T3, and
  // its line reaches D4 three cycles later in the same bank order.
  logic                   index_push [NumBanks];
  logic                   index_pop  [NumBanks];
  // The bound queue checker covers overflow and underflow.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   index_full [NumBanks];
  logic                   index_empty[NumBanks];
  logic [IndexCountWidth-1:0] index_count[NumBanks];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NumBanks; b++) begin : gen_index_queue
    assign index_push[b] = tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                           tag_outcome_t3[b].outcome == OutSnoopDone &&
                           tag_outcome_t3[b].fwd_data && !snoop_fwd_t3[b];
    assign index_pop[b]  = data_evict_line_d4[b].valid &&
                           data_evict_line_d4[b].kind == EvictLineSnoop;

    dh_fifo #(
        .Depth(IndexQueueDepth),
        .Width(SnoopIdxWidth)
    ) u_index_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (index_push[b]),
        .push_data(tag_outcome_t3[b].snp_idx),
        .full     (index_full[b]),
        .pop      (index_pop[b]),
        .pop_data (snoop_line_idx[b]),
        .empty    (index_empty[b]),
        .count    (index_count[b])
    );
  end

  // ===========================================================================
  // Snoop data entries
  // ===========================================================================
  logic       [NumSnoopEntries-1:0] snoop_ready_q;
  host_id_t                         snoop_uqid_q [NumSnoopEntries];
  logic       [      BankWidth-1:0] snoop_bank_q [NumSnoopEntries];
  logic       [NumSnoopEntries-1:0] snoop_fill_now;
  host_id_t                         snoop_fill_uqid [NumSnoopEntries];
  logic       [      BankWidth-1:0] snoop_fill_bank [NumSnoopEntries];
  logic                             snoop_grant;
  snoop_idx_t                       snoop_pick;

  always_comb begin
    snoop_fill_now = '0;
    for (int unsigned k = 0; k < NumSnoopEntries; k++) begin
      snoop_fill_uqid[k] = '0;
      snoop_fill_bank[k] = '0;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (index_pop[b]) begin
        snoop_fill_now[snoop_line_idx[b]]  = 1'b1;
        snoop_fill_uqid[snoop_line_idx[b]] = data_evict_line_d4[b].uqid;
        snoop_fill_bank[snoop_line_idx[b]] = BankWidth'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_ready_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSnoopEntries; k++) begin
        if (snoop_fill_now[k]) begin
          snoop_ready_q[k] <= 1'b1;
        end else if (snoop_grant && snoop_pick == snoop_idx_t'(k)) begin
          snoop_ready_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NumSnoopEntries; k++) begin
      if (snoop_fill_now[k]) begin
        snoop_uqid_q[k] <= snoop_fill_uqid[k];
        snoop_bank_q[k] <= snoop_fill_bank[k];
      end
    end
  end

  assign dout_snoop_data_empty = snoop_ready_q == '0;

  // ===========================================================================
  // Round-robin picks
  // ===========================================================================
  evict_idx_t fwd_pick;
  logic       fwd_any;
  logic       snoop_any;
  snoop_idx_t snoop_last_q;
  evict_idx_t wb_pick;
  logic       wb_any;
  evict_idx_t wb_last_q;
  pull_idx_t  slot_pick;
  logic       slot_any;
  pull_idx_t  slot_last_q;

  logic [NumEvictEntries-1:0] fwd_vec;
  logic [NumEvictEntries-1:0] wb_vec;
  logic [   NumPullSlots-1:0] slot_vec;

  always_comb begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      fwd_vec[e] = entry_fwd_req[e];
      wb_vec[e]  = entry_wb_req[e];
    end
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      slot_vec[s] = slot_send_req[s];
    end
  end

  // Entry forwards go lowest index first
  dh_evict_pick #(
      .Width(NumEvictEntries)
  ) u_fwd_pick (
      .request(fwd_vec),
      .last   ('1),
      .valid  (fwd_any),
      .index  (fwd_pick)
  );

  dh_evict_pick #(
      .Width(NumSnoopEntries)
  ) u_snoop_pick (
      .request(snoop_ready_q),
      .last   (snoop_last_q),
      .valid  (snoop_any),
      .index  (snoop_pick)
  );

  dh_evict_pick #(
      .Width(NumEvictEntries)
  ) u_wb_pick (
      .request(wb_vec),
      .last   (wb_last_q),
      .valid  (wb_any),
      .index  (wb_pick)
  );

  dh_evict_pick #(
      .Width(NumPullSlots)
  ) u_slot_pick (
      .request(slot_vec),
      .last   (slot_last_q),
      .valid  (slot_any),
      .index  (slot_pick)
  );

  // ===========================================================================
  // Channel arbitration
  // ===========================================================================
  // Snoop data first: entry forwards, then snoop data entries. Pull data
  // alternates between write-back entries and write-pull slots.
  logic       [CreditWidth-1:0] credit_q;
  logic                         credit_ok;
  logic                         pull_turn_q;
  logic                         send;
  send_kind_e                   send_kind;
  buffer_idx_t                  send_idx;
  logic       [  BankWidth-1:0] send_bank;
  host_id_t                     send_uqid;
  logic                         send_stale;

  assign credit_ok = credit_q != '0;

  always_comb begin
    dout_fwd_grant  = 1'b0;
    snoop_grant     = 1'b0;
    dout_wb_grant   = 1'b0;
    dout_slot_grant = 1'b0;
    send_kind       = SendFwd;
    send_idx        = {2'b00, fwd_pick};
    send_bank       = entry_bank[fwd_pick];
    send_uqid       = entry_fwd_uqid[fwd_pick];
    send_stale      = 1'b0;
    if (credit_ok) begin
      if (fwd_any) begin
        dout_fwd_grant = 1'b1;
      end else if (snoop_any) begin
        snoop_grant = 1'b1;
        send_kind   = SendSnoop;
        send_idx    = {2'b01, snoop_pick};
        send_bank   = snoop_bank_q[snoop_pick];
        send_uqid   = snoop_uqid_q[snoop_pick];
      end else if (wb_any && (!slot_any || !pull_turn_q)) begin
        dout_wb_grant = 1'b1;
        send_kind     = SendWb;
        send_idx      = {2'b00, wb_pick};
        send_bank     = entry_bank[wb_pick];
        send_uqid     = entry_wb_uqid[wb_pick];
        send_stale    = entry_stale[wb_pick];
      end else if (slot_any) begin
        dout_slot_grant = 1'b1;
        send_kind       = SendSlot;
        send_idx        = {1'b1, slot_pick};
        send_bank       = slot_bank[slot_pick];
        send_uqid       = slot_uqid[slot_pick];
      end
    end
    send = dout_fwd_grant || snoop_grant || dout_wb_grant || dout_slot_grant;
  end

  assign dout_fwd_idx  = fwd_pick;
  assign dout_wb_idx   = wb_pick;
  assign dout_slot_idx = slot_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q     <= '0;
      pull_turn_q  <= 1'b0;
      snoop_last_q <= '0;
      wb_last_q    <= '0;
      slot_last_q  <= '0;
    end else begin
      credit_q <= credit_q + CreditWidth'(d2h_data_credit_return) - CreditWidth'(send);
      if (snoop_grant) begin
        snoop_last_q <= snoop_pick;
      end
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

  // ===========================================================================
  // Store read
  // ===========================================================================
  // The store takes the index in the cycle after the grant and returns the
  // line a cycle later, while the message fields wait two stages beside it.
  assign store_read_valid = send;
  assign store_read_idx   = send_idx;
  assign store_read_bank  = send_bank;

  logic        read_valid_q;
  send_kind_e  read_kind_q;
  evict_idx_t  read_idx_q;
  host_id_t    read_uqid_q;
  logic        read_stale_q;
  logic        slot_sent_q;
  pull_idx_t   slot_sent_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      slot_sent_q  <= 1'b0;
    end else begin
      read_valid_q <= send;
      slot_sent_q  <= dout_slot_grant;
    end
  end

  // The slot index has its own register, because it fans out to every slot
  // and to the slot offers.
  always_ff @(posedge clk) begin
    if (send) begin
      read_kind_q  <= send_kind;
      read_idx_q   <= send_idx[EvictIdxWidth-1:0];
      read_uqid_q  <= send_uqid;
      read_stale_q <= send_stale;
    end
    if (dout_slot_grant) begin
      slot_sent_idx_q <= slot_pick;
    end
  end

  // Snoop queue index whose data leaves
  snoop_idx_t read_snoop_idx;

  assign read_snoop_idx     = (read_kind_q == SendFwd) ? entry_fwd_snoop[read_idx_q] :
                              read_idx_q[SnoopIdxWidth-1:0];
  assign dout_slot_sent     = slot_sent_q;
  assign dout_slot_sent_idx = slot_sent_idx_q;

  // Fields beside the line
  logic       line_valid_q;
  logic       line_snoop_q;
  host_id_t   line_uqid_q;
  logic       line_stale_q;
  snoop_idx_t line_snoop_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
      line_snoop_q <= 1'b0;
    end else begin
      line_valid_q <= read_valid_q;
      line_snoop_q <= read_valid_q && read_kind_q inside {SendFwd, SendSnoop};
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      line_uqid_q      <= read_uqid_q;
      line_stale_q     <= read_stale_q;
      line_snoop_idx_q <= read_snoop_idx;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================
  d2h_data_t  data_q;
  logic       valid_q;
  logic       done_q;
  snoop_idx_t done_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      valid_q <= line_valid_q;
      done_q  <= line_snoop_q;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_q) begin
      data_q.uqid    <= line_uqid_q;
      data_q.data    <= store_read_line;
      data_q.byte_en <= store_read_strb;
      data_q.stale   <= line_stale_q;
      done_idx_q     <= line_snoop_idx_q;
    end
  end

  assign d2h_data_valid      = valid_q;
  assign d2h_data            = data_q;
  assign evict_snp_data_done = done_q;
  assign evict_snp_data_idx  = done_idx_q;

endmodule
