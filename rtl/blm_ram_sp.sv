// Single-port RAM wrapper

module blm_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit MACRO = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // Arrays up to this size stay in flops unless MACRO asks for a macro; the flow refuses larger
  // inferred memories
  localparam longint unsigned FlopLimitBits = 4096;
  localparam longint unsigned ArrayBits = longint'(DEPTH) * longint'(WIDTH);
  localparam bit UseFlops = !MACRO && ArrayBits <= FlopLimitBits;

  // Macro shape for the tiled case
  localparam int unsigned MacroWidth =
      (WIDTH % 256 == 0) ? 256 : (WIDTH == 34) ? 34 : (WIDTH == 28) ? 28 : 0;
  localparam int unsigned MacroDepth =
      (MacroWidth == 34) ? 256 : (MacroWidth == 256 && DEPTH % 256 == 0) ? 256 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned TileColumns = (MacroWidth == 0) ? 1 : WIDTH / MacroWidth;
  localparam int unsigned TileRows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (TileRows > 1) ? $clog2(TileRows) : 1;

  if (DEPTH < 2) begin : g_bad_depth
    $error("blm_ram_sp: DEPTH %0d is below 2", DEPTH);
  end

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // Registered read, held across writes and idle cycles
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end

  end else if (MacroWidth == 0) begin : g_unsupported
    $error("blm_ram_sp: no fakeram tiling for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);

  end else begin : g_macros
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [TileRows-1:0] row_select;
    logic [WIDTH-1:0] row_rdata[TileRows];

    // Split the address into row and macro word
    if (TileRows > 1) begin : g_rows
      logic [RowWidth-1:0] row_index;
      logic [RowWidth-1:0] read_row_q;

      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row_index  = addr[AddrWidth-1:MacroAddrWidth];

      for (genvar row = 0; row < TileRows; row++) begin : g_select
        assign row_select[row] = (row_index == RowWidth'(row));
      end

      // Remember the row of the last read; writes must not move the output mux
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row_q <= row_index;
        end
      end

      assign rdata = row_rdata[read_row_q];
    end else begin : g_single_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign row_select = 1'b1;
      assign rdata      = row_rdata[0];
    end

    // Tile the macros
    for (genvar row = 0; row < TileRows; row++) begin : g_row
      for (genvar column = 0; column < TileColumns; column++) begin : g_column
        localparam int unsigned LowBit = column * MacroWidth;
        logic tile_ce;

        assign tile_ce = ce & row_select[row];

        if (MacroWidth == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata[LowBit+:MacroWidth]),
              .rd_out (row_rdata[row][LowBit+:MacroWidth])
          );
        end else if (MacroWidth == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata[LowBit+:MacroWidth]),
              .rd_out (row_rdata[row][LowBit+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata[LowBit+:MacroWidth]),
              .rd_out (row_rdata[row][LowBit+:MacroWidth])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata[LowBit+:MacroWidth]),
              .rd_out (row_rdata[row][LowBit+:MacroWidth])
          );
        end
      end
    end
  end

endmodule
