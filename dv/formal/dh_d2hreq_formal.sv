// -----------------------------------------------------------------------------
// dh_d2hreq_formal.sv : D2H request credit proof wrapper
// -----------------------------------------------------------------------------
module dh_d2hreq_formal
  import dh_pkg::*;
(
    input logic     clk,
    input logic     mshr_d2h_req_valid   [NumBanks],
    input d2h_req_t mshr_d2h_req         [NumBanks],
    input logic     evict_d2h_req_valid,
    input d2h_req_t evict_d2h_req,
    input logic     d2h_req_credit_return
);

  localparam int unsigned NumSources = NumBanks + 1;
  localparam int unsigned MaxCredits = 64;
  localparam int unsigned CreditWidth = unsigned'($clog2(MaxCredits + 1));

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // ===========================================================================
  // Unit
  // ===========================================================================
  logic     d2h_mshr_req_ready[NumBanks];
  logic     d2h_evict_req_ready;
  logic     d2h_req_valid;
  d2h_req_t d2h_req;

  dh_d2hreq u_d2hreq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mshr_d2h_req_valid   (mshr_d2h_req_valid),
      .mshr_d2h_req         (mshr_d2h_req),
      .d2h_mshr_req_ready   (d2h_mshr_req_ready),
      .evict_d2h_req_valid  (evict_d2h_req_valid),
      .evict_d2h_req        (evict_d2h_req),
      .d2h_evict_req_ready  (d2h_evict_req_ready),
      .d2h_req_valid        (d2h_req_valid),
      .d2h_req              (d2h_req),
      .d2h_req_credit_return(d2h_req_credit_return)
  );

  // ===========================================================================
  // Sources as one vector
  // ===========================================================================
  logic     [NumSources-1:0] source_valid;
  logic     [NumSources-1:0] source_ready;
  d2h_req_t [NumSources-1:0] source_req;
  d2h_req_t                  granted_req;
  logic                      send;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      source_valid[b] = mshr_d2h_req_valid[b];
      source_ready[b] = d2h_mshr_req_ready[b];
      source_req[b]   = mshr_d2h_req[b];
    end
    source_valid[NumBanks] = evict_d2h_req_valid;
    source_ready[NumBanks] = d2h_evict_req_ready;
    source_req[NumBanks]   = evict_d2h_req;
    granted_req = '0;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (source_ready[s]) begin
        granted_req = source_req[s];
      end
    end
  end

  assign send = |source_ready;

  // ===========================================================================
  // Host credit view and history
  // ===========================================================================
  // host_credit counts the credits the host has returned and not yet seen used.
  // Each source counts the sends to other sources while it waits.
  localparam int unsigned PassWidth = unsigned'($clog2(NumSources + 1));

  logic     [CreditWidth-1:0]                 host_credit_q;
  logic                                       send_q;
  d2h_req_t                                   granted_req_q;
  logic     [ NumSources-1:0]                 waiting_q;
  d2h_req_t [ NumSources-1:0]                 source_req_q;
  logic     [ NumSources-1:0][PassWidth-1:0] passed_q;

  always_ff @(posedge clk) begin
    if (reset_q) begin
      host_credit_q <= '0;
      send_q        <= 1'b0;
      waiting_q     <= '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        passed_q[s] <= '0;
      end
    end else begin
      host_credit_q <= host_credit_q + CreditWidth'(d2h_req_credit_return) - CreditWidth'(send);
      send_q        <= send;
      waiting_q     <= source_valid & ~source_ready;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (!source_valid[s] || source_ready[s]) begin
          passed_q[s] <= '0;
        end else if (send) begin
          passed_q[s] <= passed_q[s] + 1'b1;
        end
      end
    end
    granted_req_q <= granted_req;
    source_req_q  <= source_req;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (!reset_q) begin
      a_host_credit_cap :
      assume (!d2h_req_credit_return || send || (int'(host_credit_q) < MaxCredits));
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_source_held
    always_comb begin
      if (!reset_q && waiting_q[s]) begin
        a_source_held : assume (source_valid[s] && (source_req[s] == source_req_q[s]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A source that stays valid is granted before NumSources sends go to others
  always_comb begin
    if (!reset_q) begin
      a_send_with_credit : assert (!send || (host_credit_q != '0));
      a_credit_step : assert (u_d2hreq.credit_q == host_credit_q);
      a_credit_cap : assert (int'(host_credit_q) <= MaxCredits);
      a_one_grant : assert ((source_ready & (source_ready - 1'b1)) == '0);
      a_ready_needs_valid : assert ((source_ready & ~source_valid) == '0);
      a_output_valid : assert (d2h_req_valid == send_q);
      if (send_q) begin
        a_output_request : assert (d2h_req == granted_req_q);
      end
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_source
    always_comb begin
      if (!reset_q) begin
        a_served_within : assert (int'(passed_q[s]) < NumSources);
      end
    end
  end

endmodule
