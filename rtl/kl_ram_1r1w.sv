// RAM with one read and one write port: flops, or fakeregfile macros tiled in
// width and depth when KL_ASAP7_MACROS is defined and the array is over
// RAM_FLOP_MAX_BITS. Read data comes the cycle after rd_en and holds until the
// next read, and a read of the address being written returns the old word.
module kl_ram_1r1w
  import kl_pkg::*;
  import kl_ram_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                rd_en,
    input  logic [AddrBits-1:0] rd_addr,
    output logic [   Width-1:0] rd_data,
    input  logic                wr_en,
    input  logic [AddrBits-1:0] wr_addr,
    input  logic [   Width-1:0] wr_data
);

  if (Words < 2) begin : g_words_check
    $error("kl_ram_1r1w needs Words >= 2");
  end

`ifdef KL_ASAP7_MACROS
  localparam bit UseMacro = Words * Width > RAM_FLOP_MAX_BITS;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flop
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        // A read past the last word gives zero, in simulation and in the netlist alike
        rd_data <= {1'b0, rd_addr} < (AddrBits + 1)'(Words) ? mem[rd_addr] : '0;
      end
    end

  end else begin : g_macro
`ifdef KL_ASAP7_MACROS
    localparam int unsigned Shape = kl_rf_shape(Words, Width);
    localparam int unsigned TileWords = kl_rf_words(Shape);
    localparam int unsigned TileWidth = kl_rf_width(Shape);
    localparam int unsigned TileAddrBits = $clog2(TileWords);
    localparam int unsigned Rows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrBits-1:0] tile_rd_addr;
    logic [TileAddrBits-1:0] tile_wr_addr;
    logic [RowBits-1:0] rd_row;
    logic [RowBits-1:0] wr_row;
    logic [RowBits-1:0] rd_row_q;
    logic [Rows-1:0] tile_ren;
    logic [Rows-1:0] tile_wen;
    logic [PadWidth-1:0] wr_data_pad;
    logic [Rows-1:0][PadWidth-1:0] tile_rdata;
    logic [PadWidth-1:0] read_word;
    logic [Width-1:0] hold_q;
    logic read_q;

    // address split
    if (Rows > 1) begin : g_rows
      assign tile_rd_addr = rd_addr[TileAddrBits-1:0];
      assign tile_wr_addr = wr_addr[TileAddrBits-1:0];
      assign rd_row = rd_addr[AddrBits-1:TileAddrBits];
      assign wr_row = wr_addr[AddrBits-1:TileAddrBits];
    end else begin : g_one_row
      assign tile_rd_addr = TileAddrBits'(rd_addr);
      assign tile_wr_addr = TileAddrBits'(wr_addr);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    assign wr_data_pad = PadWidth'(wr_data);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign tile_ren[row] = rd_en && (rd_row == RowBits'(row));
      assign tile_wen[row] = wr_en && (wr_row == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        case (Shape)
          RF_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
                .wen_in   (tile_wen[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
                .wmask_in ('1)
            );
          end
          RF_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
                .wen_in   (tile_wen[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
                .wen_in   (tile_wen[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // read capture
    always_ff @(posedge clk) begin
      read_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
      if (read_q) begin
        hold_q <= read_word[Width-1:0];
      end
    end

    assign read_word = {1'b0, rd_row_q} < (RowBits + 1)'(Rows) ? tile_rdata[rd_row_q] : '0;
    assign rd_data   = read_q ? read_word[Width-1:0] : hold_q;

    if (PadWidth > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[PadWidth-1:Width];
    end

`endif
  end

`ifndef SYNTHESIS
  // Checks skip time zero, because with a random initial state the simulator can
  // see a clock edge there before the testbench drives the inputs.
  assert property (@(posedge clk) disable iff ($time == 0) !$isunknown(rd_en))
  else $error("kl_ram_1r1w: rd_en is unknown");

  assert property (@(posedge clk) disable iff ($time == 0) !$isunknown(wr_en))
  else $error("kl_ram_1r1w: wr_en is unknown");

  assert property (@(posedge clk) disable iff ($time == 0) rd_en |-> ({1'b0, rd_addr} < (AddrBits + 1)'(Words)))
  else $error("kl_ram_1r1w: read address %0d out of range", rd_addr);

  assert property (@(posedge clk) disable iff ($time == 0) wr_en |-> ({1'b0, wr_addr} < (AddrBits + 1)'(Words)))
  else $error("kl_ram_1r1w: write address %0d out of range", wr_addr);
`endif

endmodule
