// AXI4-Lite subordinate that turns accesses into one-at-a-time register requests.
// AW, W and AR are each taken into their own holding register, so the three channels
// are accepted independently. A sequencer then runs one access at a time against the
// register file, in the order the accesses were accepted, and answers OKAY. A write counts
// as accepted when the later of its AW and W is, and a read taken in that same cycle goes
// first, so it returns the value before the write.
module kl_regs_axil
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrBits = Cfg.axil_addr_bits
) (
    input logic clk,
    input logic rst_n,

    input  logic [AddrBits-1:0] s_axil_awaddr,
    input  logic [         2:0] s_axil_awprot,
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic [        31:0] s_axil_wdata,
    input  logic [         3:0] s_axil_wstrb,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    output logic [         1:0] s_axil_bresp,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    input  logic [AddrBits-1:0] s_axil_araddr,
    input  logic [         2:0] s_axil_arprot,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    output logic [        31:0] s_axil_rdata,
    output logic [         1:0] s_axil_rresp,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,

    output logic                reg_wr_req,
    output logic [AddrBits-1:2] reg_wr_addr,
    output logic [        31:0] reg_wr_data,
    output logic [         3:0] reg_wr_strb,
    input  logic                reg_wr_ack,
    output logic                reg_rd_req,
    output logic [AddrBits-1:2] reg_rd_addr,
    input  logic                reg_rd_ack,
    input  logic [        31:0] reg_rd_data
);

  localparam logic [1:0] RespOkay = 2'b00;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_READ,
    SEQ_WRITE
  } seq_state_e;

  logic active_q;
  logic aw_full_q;
  logic w_full_q;
  logic ar_full_q;
  logic [AddrBits-1:2] aw_addr_q;
  logic [AddrBits-1:2] ar_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  seq_state_e seq_q;
  logic write_held;
  logic write_done;
  logic write_first_q;
  logic read_next;
  logic write_next;
  logic start_read;
  logic start_write;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic unused_inputs;

  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // channel acceptance, held off until the first cycle out of reset
  assign s_axil_awready = active_q && !aw_full_q;
  assign s_axil_wready = active_q && !w_full_q;
  assign s_axil_arready = active_q && !ar_full_q;
  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr[AddrBits-1:2];
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr[AddrBits-1:2];
    end
  end

  // acceptance order
  // write_first_q is only looked at while both a read and a complete write are held. It is
  // set when the AR arrives after the write's AW and W and cleared once that write is done,
  // so a write completed later, or in the AR's own cycle, waits for the read.
  assign write_held = aw_full_q && w_full_q;
  assign write_done = seq_q == SEQ_WRITE && reg_wr_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_first_q <= 1'b0;
    end else if (ar_take) begin
      write_first_q <= write_held && !write_done;
    end else if (write_done) begin
      write_first_q <= 1'b0;
    end
  end

  // sequencer
  // The older access waits for its own response channel to drain, and the younger one
  // waits behind it.
  assign read_next   = ar_full_q && !(write_held && write_first_q);
  assign write_next  = write_held && !(ar_full_q && !write_first_q);
  assign start_read  = seq_q == SEQ_IDLE && read_next && !s_axil_rvalid;
  assign start_write = seq_q == SEQ_IDLE && write_next && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      unique case (seq_q)
        SEQ_IDLE: begin
          if (start_read) begin
            seq_q <= SEQ_READ;
          end else if (start_write) begin
            seq_q <= SEQ_WRITE;
          end
        end
        SEQ_READ: begin
          if (reg_rd_ack) begin
            seq_q <= SEQ_IDLE;
          end
        end
        SEQ_WRITE: begin
          if (reg_wr_ack) begin
            seq_q <= SEQ_IDLE;
          end
        end
        default: seq_q <= SEQ_IDLE;
      endcase

      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (write_done) begin
        aw_full_q <= 1'b0;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (write_done) begin
        w_full_q <= 1'b0;
      end
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end else if (seq_q == SEQ_READ && reg_rd_ack) begin
        ar_full_q <= 1'b0;
      end

      if (seq_q == SEQ_READ && reg_rd_ack) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
      if (write_done) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_q == SEQ_READ && reg_rd_ack) begin
      s_axil_rdata <= reg_rd_data;
    end
  end

  assign s_axil_rresp = RespOkay;
  assign s_axil_bresp = RespOkay;

  // register requests, one cycle each
  assign reg_rd_req   = start_read;
  assign reg_rd_addr  = ar_addr_q;
  assign reg_wr_req   = start_write;
  assign reg_wr_addr  = aw_addr_q;
  assign reg_wr_data  = w_data_q;
  assign reg_wr_strb  = w_strb_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("kl_regs_axil: R channel dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("kl_regs_axil: B channel dropped before bready");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_ack |-> seq_q == SEQ_READ)
  else $error("kl_regs_axil: read acknowledged while none is running");

  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_ack |-> seq_q == SEQ_WRITE)
  else $error("kl_regs_axil: write acknowledged while none is running");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rd_req |-> !s_axil_rvalid)
  else $error("kl_regs_axil: read started with a response still waiting");

  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_req |-> !s_axil_bvalid)
  else $error("kl_regs_axil: write started with a response still waiting");

  assert property (@(posedge clk) disable iff (!rst_n) !(reg_rd_req && reg_wr_req))
  else $error("kl_regs_axil: read and write started together");

  assert property (@(posedge clk) disable iff (!rst_n) write_first_q && ar_full_q |-> write_held)
  else $error("kl_regs_axil: read held behind a write that is not there");

  // the younger of a held read and a held write never starts first
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_q && write_held && write_first_q |-> !reg_rd_req)
  else $error("kl_regs_axil: read started ahead of an older write");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_q && write_held && !write_first_q |-> !reg_wr_req)
  else $error("kl_regs_axil: write started ahead of an older read");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
