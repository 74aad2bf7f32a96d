// -----------------------------------------------------------------------------
// dh_d2hreq_chk.sv : assertions for dh_d2hreq
// -----------------------------------------------------------------------------
module dh_d2hreq_chk
  import dh_pkg::*;
#(
    parameter int unsigned CreditWidth = 7
) (
    // Each property looks at a few fields of the buses it watches
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk,
    input logic                       rst_n,
    input logic                       mshr_d2h_req_valid   [NumBanks],
    input d2h_req_t                   mshr_d2h_req         [NumBanks],
    input logic                       d2h_mshr_req_ready   [NumBanks],
    input logic                       evict_d2h_req_valid,
    input d2h_req_t                   evict_d2h_req,
    input logic                       d2h_evict_req_ready,
    input logic                       d2h_req_valid,
    input d2h_req_t                   d2h_req,
    input logic                       d2h_req_credit_return,
    input logic     [CreditWidth-1:0] credit_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks start one cycle after reset. rst_n disables them as well, because
  // this flop holds a random value until the first clock edge under reset.
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  logic [NumBanks:0] ready_vec;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ready_vec[b] = d2h_mshr_req_ready[b];
    end
    ready_vec[NumBanks] = d2h_evict_req_ready;
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) |ready_vec |-> credit_q != '0)
  else $error("dh_d2hreq: sent without a credit");

  a_credit_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(credit_q) <= 64)
  else $error("dh_d2hreq: more than 64 credits");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) $onehot0(ready_vec))
  else $error("dh_d2hreq: two sources granted");

  a_credit_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) 1'b1 |=> credit_q == $past(
      credit_q
  ) + CreditWidth'($past(
      d2h_req_credit_return
  )) - CreditWidth'($past(
      |ready_vec
  )))
  else $error("dh_d2hreq: credit counter skipped or wrapped");

  // ===========================================================================
  // Output register and service bound
  // ===========================================================================
  // A source that stays valid is granted before NumBanks + 1 sends go to
  // other sources.
  localparam int unsigned NumSources = NumBanks + 1;

  logic     [NumSources-1:0]      source_valid;
  d2h_req_t                       granted_req;
  logic     [NumSources-1:0][2:0] passed_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      source_valid[b] = mshr_d2h_req_valid[b];
    end
    source_valid[NumBanks] = evict_d2h_req_valid;
    granted_req = evict_d2h_req;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (d2h_mshr_req_ready[b]) begin
        granted_req = mshr_d2h_req[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (!source_valid[s] || ready_vec[s]) begin
          passed_q[s] <= '0;
        end else if (|ready_vec) begin
          passed_q[s] <= passed_q[s] + 3'd1;
        end
      end
    end
  end

  a_output_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) |ready_vec |=> d2h_req_valid)
  else $error("dh_d2hreq: grant without a message");

  a_output_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) !(|ready_vec) |=> !d2h_req_valid)
  else $error("dh_d2hreq: message without a grant");

  a_output_request :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) |ready_vec |=> d2h_req == $past(
      granted_req
  ))
  else $error("dh_d2hreq: message differs from the granted request");

  for (genvar s = 0; s < NumSources; s++) begin : g_source
    a_served_within :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(passed_q[s]) < NumSources)
    else $error("dh_d2hreq: source %0d passed over %0d times", s, NumSources);
  end

  // ===========================================================================
  // Source handshakes
  // ===========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    d2h_req_t request;

    d2h_req_t request_q;
    logic     waiting_q;

    assign request = mshr_d2h_req[b];

    // Explicit history registers; $past inside a generate scope is avoided
    always_ff @(posedge clk) begin
      request_q <= request;
      waiting_q <= mshr_d2h_req_valid[b] && !d2h_mshr_req_ready[b];
    end

    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     d2h_mshr_req_ready[b] |-> mshr_d2h_req_valid[b])
    else $error("dh_d2hreq: ready without valid");

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     waiting_q |-> mshr_d2h_req_valid[b] && request == request_q)
    else $error("dh_d2hreq: tracker request changed before ready");
  end

  a_evict_held :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   evict_d2h_req_valid && !d2h_evict_req_ready |=>
                   evict_d2h_req_valid && evict_d2h_req == $past(
      evict_d2h_req
  ))
  else $error("dh_d2hreq: eviction request changed before ready");

  a_evict_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   d2h_evict_req_ready |-> evict_d2h_req_valid)
  else $error("dh_d2hreq: ready without valid");

  // Sanity on the credit input: the host never returns past the counter's cap
  a_return_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   d2h_req_credit_return |-> int'(credit_q) < 64 || |ready_vec)
  else $error("dh_d2hreq: credit returned past 64");

endmodule

bind dh_d2hreq dh_d2hreq_chk #(
    .CreditWidth(CreditWidth)
) u_d2hreq_chk (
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
    .d2h_req_credit_return(d2h_req_credit_return),
    .credit_q             (credit_q)
);
