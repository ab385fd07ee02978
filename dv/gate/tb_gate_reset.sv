// Reset of the synthesized top from an unknown start, with every input idle
`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int unsigned LiteAddrBits = 12;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned DataBits = 128;
  localparam int unsigned IdBits = 4;

  localparam int ResetCycles = 6;
  localparam int unsigned CheckCycles = 48;
  localparam int unsigned QuietCycles = 2;
  localparam int unsigned HandshakeCount = 10;
  localparam int unsigned ControlCount = HandshakeCount + 1;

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

  // Idle inputs
  assign s_axil_awaddr = '0;
  assign s_axil_awprot = '0;
  assign s_axil_awvalid = 1'b0;
  assign s_axil_wdata = '0;
  assign s_axil_wstrb = '0;
  assign s_axil_wvalid = 1'b0;
  assign s_axil_bready = 1'b0;
  assign s_axil_araddr = '0;
  assign s_axil_arprot = '0;
  assign s_axil_arvalid = 1'b0;
  assign s_axil_rready = 1'b0;
  assign m_axi_awready = 1'b0;
  assign m_axi_wready = 1'b0;
  assign m_axi_bid = '0;
  assign m_axi_bresp = '0;
  assign m_axi_bvalid = 1'b0;
  assign m_axi_arready = 1'b0;
  assign m_axi_rid = '0;
  assign m_axi_rdata = '0;
  assign m_axi_rresp = '0;
  assign m_axi_rlast = 1'b0;
  assign m_axi_rvalid = 1'b0;

  // Control outputs, handshakes first
  logic [ControlCount-1:0] control;
  assign control = {
    irq,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid
  };

  string control_names[ControlCount] = '{
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };

  // 2 ns clock, as in the top-level testbench
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned failures = 0;

  // Outputs are sampled on the falling edge, once the rising edge has settled.
  task automatic check_cycle(input int cycle, input bit quiet);
    for (int index = 0; index < ControlCount; index++) begin
      if ($isunknown(control[index])) begin
        failures++;
        $error("cycle %0d: %s is %b", cycle, control_names[index], control[index]);
      end else if (quiet && index < HandshakeCount && control[index]) begin
        failures++;
        $error("cycle %0d: %s is asserted during reset or the two cycles after it", cycle,
               control_names[index]);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    for (int cycle = -ResetCycles; cycle < 0; cycle++) begin
      @(negedge clk);
      check_cycle(cycle, 1'b1);
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_cycle(cycle, cycle < QuietCycles);
    end

    if (failures == 0) begin
      $display("gate reset: %0d control outputs known for %0d cycles after reset, no failures",
               ControlCount, CheckCycles);
    end else begin
      $display("gate reset: %0d failures", failures);
    end
    $finish;
  end

endmodule
