// -----------------------------------------------------------------------------
// dh_arb_wrr.sv : per-port deficit counters shared by the banks
// -----------------------------------------------------------------------------
module dh_arb_wrr
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts = DefaultPorts
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [         7:0] csr_arb_port_weight[NumPorts],
    input  logic [NumPorts-1:0] engine_ready,
    input  logic [NumPorts-1:0] engine_accept,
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

  // Reload every counter once no ready port has deficit left; ports without
  // deficit are still served when no port with deficit competes.
  assign reload = |engine_ready && !(|(engine_ready & port_has_deficit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        deficit_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (reload) begin
          deficit_q[p] <= weight[p] - 8'(engine_accept[p]);
        end else if (engine_accept[p] && port_has_deficit[p]) begin
          deficit_q[p] <= deficit_q[p] - 8'd1;
        end
      end
    end
  end

endmodule
