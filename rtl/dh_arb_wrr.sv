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
    output logic [NumPorts-1:0] port_kept_owed
);

  deficit_t deficit_q[NumPorts];
  deficit_t deficit_d[NumPorts];
  deficit_t weight   [NumPorts];
  deficit_t base     [NumPorts];
  logic     reload;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      weight[p]           = deficit_weight(csr_arb_port_weight[p]);
      port_has_deficit[p] = (deficit_q[p] > deficit_t'(0));
      port_kept_owed[p]   = port_kept[p] && (deficit_q[p] + weight[p] > deficit_t'(0));
    end
  end

  // A kept write is owed without deficit until its port has borrowed its
  // whole weight. The debt stays within one reload, so the borrowed lookups
  // are paid back in the next round and never reach the floor.
  //
  // A port held by the interlock or a data port keeps the reload back, so a
  // short block never costs it the rest of its share. An owed kept write does
  // the same, so the other ports are not given a new share while it waits for
  // its line. A port waiting for a credit does not, or credit-starved ports
  // would freeze every other share.
  assign reload = !(|(port_hold & (port_has_deficit | port_kept_owed)));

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

endmodule
