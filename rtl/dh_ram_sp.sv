// -----------------------------------------------------------------------------
// dh_ram_sp.sv : single-port RAM wrapper
// -----------------------------------------------------------------------------
module dh_ram_sp #(
    parameter int unsigned Depth     = 256,
    parameter int unsigned Width     = 576,
    parameter int unsigned AddrWidth = unsigned'($clog2(Depth))
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  localparam int unsigned MaxFlopBits = 4096;

`ifdef DH_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && ((Depth * Width) > MaxFlopBits);

  // ===========================================================================
  // Behavioural model
  // ===========================================================================
  if (!UseMacros) begin : gen_flop
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end

`ifdef DH_RAM_BACKDOOR
    // Testbench error injection
    task automatic backdoor_flip(input logic [AddrWidth-1:0] flip_addr,
                                 input logic [$clog2(Width)-1:0] flip_bit);
      mem_q[flip_addr][flip_bit] <= ~mem_q[flip_addr][flip_bit];
    endtask
`endif
  end

`ifdef DH_ASAP7_MACROS
  // ===========================================================================
  // ASAP7 macro tiling
  // ===========================================================================
  if (UseMacros) begin : gen_macro
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroAddrWidth = 8;
    localparam int unsigned WideWidth = 256;
    localparam int unsigned NarrowWidth = 64;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumWide = Width / WideWidth;
    localparam int unsigned NarrowBits = Width - NumWide * WideWidth;
    localparam int unsigned NumNarrow = (NarrowBits + NarrowWidth - 1) / NarrowWidth;
    localparam int unsigned PaddedWidth = NumWide * WideWidth + NumNarrow * NarrowWidth;
    localparam int unsigned RowWidth       =
        (AddrWidth > MacroAddrWidth) ? AddrWidth - MacroAddrWidth : 1;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] rdata_row    [NumRows];

    // Address split
    if (AddrWidth > MacroAddrWidth) begin : gen_rows
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row        = addr[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign row        = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata);

    // Macro array
    for (genvar r = 0; r < NumRows; r++) begin : gen_row
      logic row_ce;

      assign row_ce = ce && (row == RowWidth'(r));

      for (genvar c = 0; c < NumWide; c++) begin : gen_wide
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[c*WideWidth+:WideWidth]),
            .rd_out (rdata_row[r][c*WideWidth+:WideWidth])
        );
      end

      for (genvar c = 0; c < NumNarrow; c++) begin : gen_narrow
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[NumWide*WideWidth+c*NarrowWidth+:NarrowWidth]),
            .rd_out (rdata_row[r][NumWide*WideWidth+c*NarrowWidth+:NarrowWidth])
        );
      end
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = rdata_row[read_row_q][Width-1:0];
  end
`endif

endmodule
