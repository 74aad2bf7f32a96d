// -----------------------------------------------------------------------------
// dh_evict_pull.sv : write-pull slots for non-allocating writes
// -----------------------------------------------------------------------------
module dh_evict_pull
  import dh_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // allocation and data
  input trk_alloc_t  tag_mshr_alloc_t2 [NumBanks],
  input evict_line_t data_evict_line_d4[NumBanks],
  input line_data_t  data_evict_data_d4[NumBanks],
  input line_strb_t  data_evict_strb_d4[NumBanks],

  // pulls and cancels naming a tracker
  // Slots ignore the entry field.
  /* verilator lint_off UNUSEDSIGNAL */
  input  evict_rsp_t h2drx_evict_rsp,
  /* verilator lint_on UNUSEDSIGNAL */
  input  pull_done_t mshr_evict_pull_cancel,
  output pull_done_t evict_mshr_pull_done,

  // slot view for the offers
  output logic      slot_busy      [NumPullSlots],
  output part_idx_t slot_part      [NumPullSlots],
  output logic      slot_free_early[NumPullSlots],

  // D2H Data requests and grant
  output logic       slot_send_req  [NumPullSlots],
  output host_id_t   slot_uqid      [NumPullSlots],
  output line_data_t slot_line      [NumPullSlots],
  output line_strb_t slot_strb      [NumPullSlots],
  input  logic       dout_slot_grant,
  input  pull_idx_t  dout_slot_idx
);

  // ===========================================================================
  // Slot state
  // ===========================================================================
  logic       busy_q    [NumPullSlots];
  trk_idx_t   trk_q     [NumPullSlots];
  part_idx_t  part_q    [NumPullSlots];
  logic       filled_q  [NumPullSlots];
  logic       pulled_q  [NumPullSlots];
  logic       cancel_q  [NumPullSlots];
  host_id_t   uqid_q    [NumPullSlots];
  line_data_t line_q    [NumPullSlots];
  line_strb_t strb_q    [NumPullSlots];

  // ===========================================================================
  // Events per slot
  // ===========================================================================
  logic       alloc_now [NumPullSlots];
  trk_alloc_t alloc_in  [NumPullSlots];
  logic       fill_now  [NumPullSlots];
  line_data_t fill_data [NumPullSlots];
  line_strb_t fill_strb [NumPullSlots];
  logic       pull_now  [NumPullSlots];
  logic       cancel_now[NumPullSlots];
  logic       grant_now [NumPullSlots];

  logic       rsp_pull;

  assign rsp_pull = h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker &&
                    (h2drx_evict_rsp.opcode == H2dWritePull ||
                     (h2drx_evict_rsp.opcode == H2dGoWritePull && h2drx_evict_rsp.state != GoErr));

  always_comb begin
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      alloc_now[s] = 1'b0;
      alloc_in[s]  = '0;
      fill_now[s]  = 1'b0;
      fill_data[s] = '0;
      fill_strb[s] = '0;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_mshr_alloc_t2[b].valid && tag_mshr_alloc_t2[b].pull_valid) begin
        alloc_now[tag_mshr_alloc_t2[b].pull] = 1'b1;
        alloc_in[tag_mshr_alloc_t2[b].pull]  = tag_mshr_alloc_t2[b];
      end
      if (data_evict_line_d4[b].valid && data_evict_line_d4[b].kind == EvictLinePull) begin
        fill_now[data_evict_line_d4[b].pull]  = 1'b1;
        fill_data[data_evict_line_d4[b].pull] = data_evict_data_d4[b];
        fill_strb[data_evict_line_d4[b].pull] = data_evict_strb_d4[b];
      end
    end

    // tracker match over the slots
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      logic owner;
      owner = busy_q[s] && !cancel_q[s];
      pull_now[s] = owner && rsp_pull && trk_q[s] == h2drx_evict_rsp.trk;
      cancel_now[s] = owner && mshr_evict_pull_cancel.valid &&
                      trk_q[s] == mshr_evict_pull_cancel.trk;
      grant_now[s] = dout_slot_grant && dout_slot_idx == pull_idx_t'(s);
    end
  end

  // A cancelled slot stays busy until its line has arrived, so the late write
  // cannot land in a reused slot.
  logic slot_free_now[NumPullSlots];

  always_comb begin
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      slot_free_early[s] = busy_q[s] && cancel_q[s] && filled_q[s];
      slot_free_now[s]   = grant_now[s] || slot_free_early[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NumPullSlots; s++) begin
        busy_q[s]   <= 1'b0;
        filled_q[s] <= 1'b0;
        pulled_q[s] <= 1'b0;
        cancel_q[s] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < NumPullSlots; s++) begin
        if (alloc_now[s]) begin
          busy_q[s]   <= 1'b1;
          filled_q[s] <= 1'b0;
          pulled_q[s] <= 1'b0;
          cancel_q[s] <= 1'b0;
        end else begin
          if (slot_free_now[s]) begin
            busy_q[s] <= 1'b0;
          end
          if (fill_now[s]) begin
            filled_q[s] <= 1'b1;
          end
          if (pull_now[s]) begin
            pulled_q[s] <= 1'b1;
          end
          if (cancel_now[s] && !grant_now[s]) begin
            cancel_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      if (alloc_now[s]) begin
        trk_q[s]  <= alloc_in[s].trk;
        part_q[s] <= alloc_in[s].part;
      end
      if (pull_now[s]) begin
        uqid_q[s] <= h2drx_evict_rsp.uqid;
      end
      if (fill_now[s]) begin
        line_q[s] <= fill_data[s];
        strb_q[s] <= fill_strb[s];
      end
    end
  end

  // ===========================================================================
  // Pull done
  // ===========================================================================
  pull_done_t pull_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_done_q <= '0;
    end else begin
      pull_done_q.valid <= dout_slot_grant;
      if (dout_slot_grant) begin
        pull_done_q.trk <= trk_q[dout_slot_idx];
      end
    end
  end

  assign evict_mshr_pull_done = pull_done_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int unsigned s = 0; s < NumPullSlots; s++) begin
      slot_busy[s]     = busy_q[s];
      slot_part[s]     = part_q[s];
      slot_send_req[s] = busy_q[s] && filled_q[s] && pulled_q[s] && !cancel_q[s];
      slot_uqid[s]     = uqid_q[s];
      slot_line[s]     = line_q[s];
      slot_strb[s]     = strb_q[s];
    end
  end

endmodule
