// Single-port RAM: flops, or fakeram7 macros tiled in width and depth when
// KL_ASAP7_MACROS is defined and the array is over RAM_FLOP_MAX_BITS. Read data
// comes the cycle after en && !we and holds until the next read. The macro path
// keeps its own copy of the last read word, because the macro output is only
// valid for the one cycle after a read.
module kl_ram_sp
  import kl_pkg::*;
  import kl_ram_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                en,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

  if (Words < 2) begin : g_words_check
    $error("kl_ram_sp needs Words >= 2");
  end

`ifdef KL_ASAP7_MACROS
  localparam bit UseMacro = Words * Width > RAM_FLOP_MAX_BITS;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flop
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          // A read past the last word gives zero, in simulation and in the netlist alike
          rdata <= {1'b0, addr} < (AddrBits + 1)'(Words) ? mem[addr] : '0;
        end
      end
    end

  end else begin : g_macro
`ifdef KL_ASAP7_MACROS
    localparam int unsigned Shape = kl_sp_shape(Words, Width);
    localparam int unsigned TileWords = kl_sp_words(Shape);
    localparam int unsigned TileWidth = kl_sp_width(Shape);
    localparam int unsigned TileAddrBits = $clog2(TileWords);
    localparam int unsigned Rows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrBits-1:0] tile_addr;
    logic [RowBits-1:0] row_sel;
    logic [RowBits-1:0] row_q;
    logic [Rows-1:0] tile_ce;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] tile_rdata;
    logic [PadWidth-1:0] read_word;
    logic [Width-1:0] hold_q;
    logic read_q;

    // address split
    if (Rows > 1) begin : g_rows
      assign tile_addr = addr[TileAddrBits-1:0];
      assign row_sel   = addr[AddrBits-1:TileAddrBits];
    end else begin : g_one_row
      assign tile_addr = TileAddrBits'(addr);
      assign row_sel   = '0;
    end

    assign wdata_pad = PadWidth'(wdata);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign tile_ce[row] = en && (row_sel == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        case (Shape)
          SP_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          SP_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          SP_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          SP_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          SP_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out (tile_rdata[row][col*TileWidth+:TileWidth])
            );
          end
        endcase
      end
    end

    // read capture
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        row_q <= row_sel;
      end
      if (read_q) begin
        hold_q <= read_word[Width-1:0];
      end
    end

    assign read_word = {1'b0, row_q} < (RowBits + 1)'(Rows) ? tile_rdata[row_q] : '0;
    assign rdata = read_q ? read_word[Width-1:0] : hold_q;

    if (PadWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[PadWidth-1:Width];
    end

`endif
  end

`ifndef SYNTHESIS
  // Checks skip time zero, because with a random initial state the simulator can
  // see a clock edge there before the testbench drives the inputs.
  assert property (@(posedge clk) disable iff ($time == 0) !$isunknown(en))
  else $error("kl_ram_sp: en is unknown");

  assert property (@(posedge clk) disable iff ($time == 0) en |-> !$isunknown(we))
  else $error("kl_ram_sp: we is unknown");

  assert property (@(posedge clk) disable iff ($time == 0) en |-> ({1'b0, addr} < (AddrBits + 1)'(Words)))
  else $error("kl_ram_sp: address %0d out of range", addr);
`endif

endmodule
