// -----------------------------------------------------------------------------
// dh_arb_wrr.sv : per-port lookup deficit counters shared by the banks
// -----------------------------------------------------------------------------
module dh_arb_wrr
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts = DefaultPorts
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [         7:0] csr_arb_port_weight[NumPorts],
    input  logic [NumPorts-1:0] port_hold,
    input  logic [NumPorts-1:0] port_accept,
    output logic [NumPorts-1:0] port_has_deficit
);

  logic [7:0] deficit_q[NumPorts];
  logic [7:0] weight   [NumPorts];
  logic       reload;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      weight[p]           = (csr_arb_port_weight[p] == 8'd0) ? 8'd1 : csr_arb_port_weight[p];
      port_has_deficit[p] = (deficit_q[p] != 8'd0);
    end
  end

  // A port held by the interlock or a data port keeps the reload back, so a
  // short block never costs it the rest of its share. A port waiting for a
  // credit does not, or credit-starved ports would freeze every other share.
  assign reload = !(|(port_hold & port_has_deficit));

  // ===========================================================================
  // Counters
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        deficit_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (reload) begin
          deficit_q[p] <= weight[p] - 8'(port_accept[p]);
        end else if (port_accept[p] && port_has_deficit[p]) begin
          deficit_q[p] <= deficit_q[p] - 8'd1;
        end
      end
    end
  end

endmodule
