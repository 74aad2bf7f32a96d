// -----------------------------------------------------------------------------
// dh_d2hreq.sv : D2H request arbitration and credits
// -----------------------------------------------------------------------------
module dh_d2hreq
  import dh_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     mshr_d2h_req_valid   [NumBanks],
    input  d2h_req_t mshr_d2h_req         [NumBanks],
    output logic     d2h_mshr_req_ready   [NumBanks],
    input  logic     evict_d2h_req_valid,
    input  d2h_req_t evict_d2h_req,
    output logic     d2h_evict_req_ready,
    output logic     d2h_req_valid,
    output d2h_req_t d2h_req,
    input  logic     d2h_req_credit_return
);

  localparam int unsigned NumSources = NumBanks + 1;
  localparam int unsigned SourceWidth = unsigned'($clog2(NumSources));
  localparam int unsigned MaxCredits = 64;
  localparam int unsigned CreditWidth = unsigned'($clog2(MaxCredits + 1));

  logic     [NumSources-1:0] source_valid;
  d2h_req_t                  source_req   [NumSources];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      source_valid[b] = mshr_d2h_req_valid[b];
      source_req[b]   = mshr_d2h_req[b];
    end
    source_valid[NumBanks] = evict_d2h_req_valid;
    source_req[NumBanks]   = evict_d2h_req;
  end

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================
  logic [SourceWidth-1:0] next_q;
  logic [CreditWidth-1:0] credit_q;
  logic                   has_credit;
  logic                   send;
  logic [SourceWidth-1:0] pick;

  assign has_credit = credit_q != '0;

  always_comb begin
    send = 1'b0;
    pick = next_q;
    for (int unsigned i = 0; i < NumSources; i++) begin
      logic [SourceWidth:0] index;
      index = {1'b0, next_q} + (SourceWidth + 1)'(i);
      if (index >= (SourceWidth + 1)'(NumSources)) begin
        index = index - (SourceWidth + 1)'(NumSources);
      end
      if (!send && source_valid[index[SourceWidth-1:0]]) begin
        send = 1'b1;
        pick = index[SourceWidth-1:0];
      end
    end
    send = send && has_credit;
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      d2h_mshr_req_ready[b] = send && pick == SourceWidth'(b);
    end
    d2h_evict_req_ready = send && pick == SourceWidth'(NumBanks);
  end

  // ===========================================================================
  // Credits and output register
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q        <= '0;
      credit_q      <= '0;
      d2h_req_valid <= 1'b0;
    end else begin
      credit_q      <= credit_q + CreditWidth'(d2h_req_credit_return) - CreditWidth'(send);
      d2h_req_valid <= send;
      if (send) begin
        next_q <= (pick == SourceWidth'(NumSources - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      d2h_req <= source_req[pick];
    end
  end

endmodule
