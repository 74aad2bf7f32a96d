// -----------------------------------------------------------------------------
// dh_arb_wrr.sv : per-port lookup deficit counters shared by the banks
// -----------------------------------------------------------------------------
module dh_arb_wrr
  import dh_pkg::*;
  import dh_arb_pkg::*;
#(
    parameter int unsigned NumPorts = DefaultPorts
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [         7:0] csr_arb_port_weight[NumPorts],
    input  logic [NumPorts-1:0] port_hold,
    input  logic [NumPorts-1:0] port_kept,
    input  logic [NumPorts-1:0] port_accept,
    output logic [NumPorts-1:0] port_has_deficit,
    output logic [NumPorts-1:0] port_due
);

  deficit_t                deficit_q[NumPorts];
  deficit_t                deficit_d[NumPorts];
  deficit_t                weight   [NumPorts];
  deficit_t                base     [NumPorts];
  logic     [NumPorts-1:0] due_q;
  logic                    reload;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      weight[p]           = deficit_weight(csr_arb_port_weight[p]);
      port_has_deficit[p] = (deficit_q[p] > deficit_t'(0));
    end
  end

  assign port_due = due_q;

  // A port held by the interlock or a data port keeps the reload back, so a
  // short block never costs it the rest of its share. A due kept write does
  // the same, so it is picked before the shares are renewed again. A port
  // waiting for a credit does not, or credit-starved ports would freeze every
  // other share.
  assign reload = !(|(port_hold & (port_has_deficit | due_q)));

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Every slot is charged, so a port served without deficit goes below zero
  // and gets that much less after the next reload. Deficit left over at a
  // reload is dropped, so an idle port cannot save up a burst.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      base[p] = deficit_q[p];
      if (reload) begin
        base[p] = (deficit_q[p] > deficit_t'(0)) ? weight[p] : deficit_q[p] + weight[p];
      end
      deficit_d[p] = base[p];
      if (port_accept[p] && (base[p] > DeficitFloor)) begin
        deficit_d[p] = base[p] - deficit_t'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        deficit_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (reload || port_accept[p]) begin
          deficit_q[p] <= deficit_d[p];
        end
      end
    end
  end

  // ===========================================================================
  // Due kept writes
  // ===========================================================================
  // A kept write that a reload leaves without deficit is owed one lookup
  // until its pick. Only a port whose debt reached its weight gets this, once
  // per reload, and the pick is charged, so the shares stay exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_accept[p] || !port_kept[p]) begin
          due_q[p] <= 1'b0;
        end else if (reload && (base[p] <= deficit_t'(0))) begin
          due_q[p] <= 1'b1;
        end
      end
    end
  end

endmodule
