// Replays a recorded run of the top on the RTL or the netlist and logs every AXI write it makes
`timescale 1ns / 1ps

module tb_gate_replay;

  localparam int unsigned LiteAddrBits = 12;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned DataBits = 128;
  localparam int unsigned IdBits = 4;

  // Trace lines as dv/gate/replay_files.py writes them
  localparam int unsigned InputBits = 218;
  localparam int unsigned LineBits = 220;
  localparam int unsigned MaxCycles = 1 << 18;
  localparam int unsigned ProgressCycles = 1000;

  logic clk;
  logic rst_n;

  logic [LiteAddrBits-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [LiteAddrBits-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [IdBits-1:0] m_axi_awid;
  logic [AddrBits-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DataBits-1:0] m_axi_wdata;
  logic [DataBits/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [IdBits-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [IdBits-1:0] m_axi_arid;
  logic [AddrBits-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [IdBits-1:0] m_axi_rid;
  logic [DataBits-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic irq;

  klatovy_ldpc u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );


  logic [LineBits-1:0] trace[MaxCycles];
  logic [LineBits-1:0] line;

  assign {
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid
  } = line[InputBits-1:0];

  // First rising edge at 2 ns and a 2 ns period, as in the top-level testbench
  initial begin
    clk = 1'b0;
    #2;
    forever begin
      clk = 1'b1;
      #1;
      clk = 1'b0;
      #1;
    end
  end

  string folder;
  int unsigned cycles;
  int writes;

  task automatic open_files();
    int file;
    if (!$value$plusargs("replay_dir=%s", folder)) $fatal(1, "replay: no +replay_dir given");
    file = $fopen({folder, "/cycles.txt"}, "r");
    if (file == 0) $fatal(1, "replay: cannot open %s/cycles.txt", folder);
    if ($fscanf(file, "%d", cycles) != 1)
      $fatal(1, "replay: no cycle count in %s/cycles.txt", folder);
    $fclose(file);
    if (cycles == 0 || cycles > MaxCycles)
      $fatal(1, "replay: %0d cycles, at most %0d", cycles, MaxCycles);
    $readmemh({folder, "/inputs.hex"}, trace);
    if ($isunknown(trace[cycles-1][InputBits-1]))
      $fatal(1, "replay: the trace ends before cycle %0d", cycles);
    writes = $fopen({folder, "/writes.txt"}, "w");
    if (writes == 0) $fatal(1, "replay: cannot write %s/writes.txt", folder);
  endtask

  // Handshakes of the rising edge to come, sampled once the inputs of the cycle have settled
  task automatic log_writes(input int unsigned cycle);
    if ($isunknown(m_axi_awvalid && m_axi_awready)) begin
      $fdisplay(writes, "unknown aw %0d", cycle);
    end else if (m_axi_awvalid && m_axi_awready) begin
      $fdisplay(writes, "aw %0d %h %h %h %h %h", cycle, m_axi_awid, m_axi_awaddr, m_axi_awlen,
                m_axi_awsize, m_axi_awburst);
    end
    if ($isunknown(m_axi_wvalid && m_axi_wready)) begin
      $fdisplay(writes, "unknown w %0d", cycle);
    end else if (m_axi_wvalid && m_axi_wready) begin
      $fdisplay(writes, "w %0d %h %h %h", cycle, m_axi_wdata, m_axi_wstrb, m_axi_wlast);
    end
  endtask

  // Line 0 also stands for the time before the first falling edge, when reset is already low.
  initial begin
    open_files();
    line = trace[0];
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      line = trace[cycle];
      #0.5;
      log_writes(cycle);
      if (cycle % ProgressCycles == 0) $display("replay: cycle %0d of %0d", cycle, cycles);
    end
    $fdisplay(writes, "end %0d", cycles);
    $fclose(writes);
    $display("replay: %0d cycles replayed", cycles);
    $finish;
  end

endmodule
