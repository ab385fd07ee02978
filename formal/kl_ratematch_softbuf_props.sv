// Checks on the HARQ commit stage, bound into every kl_ratematch_softbuf
module kl_ratematch_softbuf_props
  import kl_pkg::*;
#(
    localparam int unsigned SlotWords = MAX_N / LANES,
    localparam int unsigned RamWords = HARQ_SLOTS * SlotWords,
    localparam int unsigned RamAddrBits = $clog2(RamWords)
) (
    input logic                            clk,
    input logic                            rst_n,
    input kl_code_table_t                  codes,
    input kl_load_req_t                    job,
    input kl_status_t                      job_status,
    input logic                            job_valid,
    input logic                            job_ready,
    input logic         [  HARQ_SLOTS-1:0] slot_valid,
    input kl_load_rsp_t                    load_rsp,
    input logic                            load_rsp_valid,
    input logic                            load_rsp_ready,
    input logic                            ram_we,
    input logic         [RamAddrBits-1:0]  ram_addr,
    input logic                            clearing
);

  // job in the stage, from its accept to its response
  logic busy_q;
  kl_job_t job_q;
  logic [SLOT_BITS-1:0] slot_q;
  logic fetch_ok_q;
  logic wrote_q;
  logic [HARQ_SLOTS-1:0] valid_q;
  logic accept;
  logic rsp_fire;

  assign accept = job_valid && job_ready;
  assign rsp_fire = load_rsp_valid && load_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      job_q <= '0;
      slot_q <= '0;
      fetch_ok_q <= 1'b0;
      wrote_q <= 1'b0;
      valid_q <= '0;
    end else begin
      valid_q <= slot_valid;
      if (ram_we) begin
        wrote_q <= 1'b1;
      end
      if (rsp_fire) begin
        busy_q <= 1'b0;
      end
      if (accept) begin
        busy_q <= 1'b1;
        job_q <= job.job;
        slot_q <= job.slot;
        fetch_ok_q <= job_status == KL_ST_OK;
        wrote_q <= 1'b0;
      end
    end
  end

  // every slot word written, in address order, before the first job
  // The zero data is left to the simulator's assertion in the RTL, because
  // checking it here would pull the whole slot RAM into the proof.
  logic [RamAddrBits:0] cleared_q;
  logic clear_ok;
  logic clear_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= '0;
    end else if (clearing && cleared_q < (RamAddrBits + 1)'(RamWords)) begin
      cleared_q <= cleared_q + 1'b1;
    end
  end

  assign clear_ok = ram_we && {1'b0, ram_addr} == cleared_q && !busy_q
      && cleared_q < (RamAddrBits + 1)'(RamWords);
  assign clear_done = cleared_q == (RamAddrBits + 1)'(RamWords) && !clearing;

  // a slot write lands in the slot of a job whose fetch succeeded
  logic [RamAddrBits-1:0] slot_base;
  logic write_ok;

  assign slot_base = RamAddrBits'(slot_q) * RamAddrBits'(SlotWords);
  assign write_ok = busy_q && fetch_ok_q && ram_addr >= slot_base
      && ram_addr < slot_base + RamAddrBits'(SlotWords);

  // a slot turns valid only through a job that wrote it
  logic [HARQ_SLOTS-1:0] rose;
  logic valid_ok;

  assign rose = slot_valid & ~valid_q;
  assign valid_ok = rose == '0 || (busy_q && fetch_ok_q && rose == HARQ_SLOTS'(1) << slot_q);

  // one response per job, for that job, with COMBINED set exactly when its slot was written
  logic rsp_ok;

  assign rsp_ok = busy_q && load_rsp.job == job_q && load_rsp.combined == wrote_q
      && (fetch_ok_q ? wrote_q && (load_rsp.status == KL_ST_OK || load_rsp.status == KL_ST_ABORTED)
                     : load_rsp.status != KL_ST_OK);

  // the code of a job whose fetch succeeded passed the commit checks
  kl_code_t code;
  logic code_ok;

  assign code = codes[job.code];
  assign code_ok = (code.z == 7'd16 || code.z == 7'd32 || code.z == 7'd48 || code.z == 7'd64)
      && code.mb >= 2 && code.mb < code.nb && code.nb <= (COL_BITS + 1)'(MAX_NB)
      && 10'(code.nb) * 10'(code.z) <= 10'(MAX_N)
      && 10'(code.punct) + 10'(code.shorten) < (10'(code.nb) - 10'(code.mb)) * 10'(code.z);

`ifdef FORMAL
  env_code: assume property (@(posedge clk) disable iff (!rst_n)
      !(job_valid && job_status == KL_ST_OK) || code_ok);

  sb_clear: assert property (@(posedge clk) disable iff (!rst_n) !clearing || clear_ok);
  sb_clear_first: assert property (@(posedge clk) disable iff (!rst_n) !accept || clear_done);
  sb_write_slot: assert property (@(posedge clk) disable iff (!rst_n) !ram_we || clearing || write_ok);
  sb_valid_rise: assert property (@(posedge clk) disable iff (!rst_n) valid_ok);
  sb_response: assert property (@(posedge clk) disable iff (!rst_n) !rsp_fire || rsp_ok);
  sb_accept: assert property (@(posedge clk) disable iff (!rst_n) !accept || !busy_q || rsp_fire);
`else
  /* verilator lint_off SYNCASYNCNET */
  env_code: assume property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_status == KL_ST_OK |-> code_ok)
  else $error("kl_ratematch_softbuf_props: job %0d uses a code that would fail its commit", job.job);

  sb_clear: assert property (@(posedge clk) disable iff (!rst_n) clearing |-> clear_ok)
  else $error("kl_ratematch_softbuf_props: clear wrote word %0d out of order", ram_addr);

  sb_clear_first: assert property (@(posedge clk) disable iff (!rst_n) accept |-> clear_done)
  else $error("kl_ratematch_softbuf_props: job accepted before every slot word was cleared");

  sb_write_slot: assert property (@(posedge clk) disable iff (!rst_n) ram_we && !clearing |-> write_ok)
  else $error("kl_ratematch_softbuf_props: slot word %0d written outside the slot of a good fetch", ram_addr);

  sb_valid_rise: assert property (@(posedge clk) disable iff (!rst_n) rose != '0 |-> valid_ok)
  else $error("kl_ratematch_softbuf_props: slot valid bits %h rose outside a good commit", rose);

  sb_response: assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> rsp_ok)
  else $error("kl_ratematch_softbuf_props: response for job %0d out of place", load_rsp.job);

  sb_accept: assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy_q || rsp_fire)
  else $error("kl_ratematch_softbuf_props: job accepted before the last one answered");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

bind kl_ratematch_softbuf kl_ratematch_softbuf_props u_props (.*);
