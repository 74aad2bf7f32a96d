// -----------------------------------------------------------------------------
// dh_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// -----------------------------------------------------------------------------
module dh_ram_1r1w #(
    parameter int unsigned Depth     = 64,
    parameter int unsigned Width     = 64,
    parameter int unsigned AddrWidth = unsigned'($clog2(Depth))
) (
    input  logic                 clk,
    input  logic                 re,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    Width-1:0] rdata,
    input  logic                 we,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    Width-1:0] wdata,
    input  logic [    Width-1:0] wmask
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
      if (we) begin
        mem_q[waddr] <= (mem_q[waddr] & ~wmask) | (wdata & wmask);
      end
      if (re) begin
        rdata <= mem_q[raddr];
      end
    end
  end

`ifdef DH_ASAP7_MACROS
  // ===========================================================================
  // ASAP7 macro tiling
  // ===========================================================================
  // Arrays of up to 64 words use fakeregfile_64x64, deeper ones
  // fakeregfile_128x64 rows.
  if (UseMacros) begin : gen_macro
    localparam bit Deep = Depth > 64;
    localparam int unsigned MacroDepth = Deep ? 128 : 64;
    localparam int unsigned MacroAddrWidth = Deep ? 7 : 6;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = NumColumns * MacroWidth;
    localparam int unsigned RowWidth       =
        (AddrWidth > MacroAddrWidth) ? AddrWidth - MacroAddrWidth : 1;

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] wmask_padded;
    logic [   PaddedWidth-1:0] rdata_row    [NumRows];

    // Address split
    if (AddrWidth > MacroAddrWidth) begin : gen_rows
      assign macro_raddr = raddr[MacroAddrWidth-1:0];
      assign macro_waddr = waddr[MacroAddrWidth-1:0];
      assign read_row    = raddr[AddrWidth-1:MacroAddrWidth];
      assign write_row   = waddr[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign macro_raddr = MacroAddrWidth'(raddr);
      assign macro_waddr = MacroAddrWidth'(waddr);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    assign wdata_padded = PaddedWidth'(wdata);
    assign wmask_padded = PaddedWidth'(wmask);

    // Macro array
    for (genvar r = 0; r < NumRows; r++) begin : gen_row
      logic row_re;
      logic row_we;

      assign row_re = re && (read_row == RowWidth'(r));
      assign row_we = we && (write_row == RowWidth'(r));

      for (genvar c = 0; c < NumColumns; c++) begin : gen_column
        if (Deep) begin : gen_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_row[r][c*MacroWidth+:MacroWidth]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = rdata_row[read_row_q][Width-1:0];
  end
`endif

endmodule
