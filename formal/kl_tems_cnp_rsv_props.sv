// Proof checks on the shared ports of the check-node reservation with both kinds, bound
// into kl_cnp_rsv
module kl_tems_cnp_rsv_props
  import kl_pkg::*;
  import kl_cnp_pkg::*;
#(
    parameter kl_cfg_t Cfg = KL_CFG,
    parameter int unsigned Lead = 32,
    parameter int unsigned PortBits = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rsv_valid,
    input logic       [RW_BITS-1:0] rsv_dc,
    input kl_cnp_kind_t             rsv_kind,
    input logic                     rsv_ready,
    input logic  [(1<<RW_BITS)-1:0] fits_q,
    input logic  [(1<<RW_BITS)-1:0] tems_port_fits_q,
    input logic      [PortBits-1:0] in_busy_q,
    input logic      [PortBits-1:0] out_busy_q
);

  localparam int unsigned MinDc = Cfg.min_row_weight;
  localparam int unsigned EmsMaxDc = Cfg.ems_max_row_weight;
  localparam int unsigned TemsMaxDc = Cfg.max_row_weight;
  localparam int unsigned DcValues = 1 << RW_BITS;
  localparam int unsigned AgeBits = PortBits + 1;

  typedef logic [AgeBits-1:0] age_t;
  typedef age_t age_by_row_t[2*DcValues];

  // First and last output beat of a row of each kind and weight, and its last input beat,
  // in cycles from the accept. Index {kind, dc}.
  function automatic age_by_row_t port_table(int unsigned port);
    age_by_row_t ages;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned dc = 0; dc < DcValues; dc++) begin
        int unsigned max_dc;
        max_dc = kind == int'(KL_CNP_TEMS) ? TemsMaxDc : EmsMaxDc;
        ages[kind*DcValues+dc] = '0;
        if (dc >= MinDc && dc <= max_dc) begin
          case (port)
            0: ages[kind*DcValues+dc] = age_t'(Lead + MSG_LEN * dc - 1);
            1: ages[kind*DcValues+dc] = age_t'(Lead + (kind == int'(KL_CNP_TEMS)
                ? kl_tems_out_start(dc, 0) : kl_cnp_out_start(dc, dc - 1)));
            default: ages[kind*DcValues+dc] = age_t'(Lead + MSG_LEN - 1 + (kind == int'(KL_CNP_TEMS)
                ? kl_tems_out_start(dc, dc - 1) : kl_cnp_out_start(dc, 0)));
          endcase
        end
      end
    end
    return ages;
  endfunction

  localparam age_by_row_t InLast = port_table(0);
  localparam age_by_row_t OutFirst = port_table(1);
  localparam age_by_row_t OutLast = port_table(2);

  // the latest admitted row, kept until both ports have passed it
  logic accept;
  logic latest_valid_q;
  kl_cnp_kind_t latest_kind_q;
  logic [RW_BITS-1:0] latest_dc_q;
  age_t latest_age_q;
  age_t in_last;
  age_t out_last;

  assign accept = rsv_valid && rsv_ready;
  assign in_last = InLast[{latest_kind_q, latest_dc_q}];
  assign out_last = OutLast[{latest_kind_q, latest_dc_q}];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_valid_q <= 1'b0;
      latest_kind_q <= KL_CNP_EMS;
      latest_dc_q <= '0;
      latest_age_q <= '0;
    end else if (accept) begin
      latest_valid_q <= 1'b1;
      latest_kind_q <= rsv_kind;
      latest_dc_q <= rsv_dc;
      latest_age_q <= age_t'(1);
    end else if (latest_valid_q) begin
      if (latest_age_q > out_last) begin
        latest_valid_q <= 1'b0;
      end else begin
        latest_age_q <= latest_age_q + 1'b1;
      end
    end
  end

  // A new row's first input and output beats come after the latest row's last ones. Rows
  // use each port in admission order, so no two rows ever hold a port at once.
  logic in_free;
  logic out_free;

  assign in_free = !latest_valid_q || latest_age_q + age_t'(Lead) > in_last;
  assign out_free = !latest_valid_q || latest_age_q + OutFirst[{rsv_kind, rsv_dc}] > out_last;

  // a weight fits only if the ports are free for it
  logic fits_ok;

  always_comb begin
    fits_ok = 1'b1;
    for (int dc = 0; dc < DcValues; dc++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic fits;
        age_t first;
        fits = kind == int'(KL_CNP_TEMS) ? tems_port_fits_q[dc] : fits_q[dc];
        first = OutFirst[kind*DcValues+dc];
        if (fits && (first == '0 || !in_free
            || (latest_valid_q && latest_age_q + first <= out_last))) begin
          fits_ok = 1'b0;
        end
      end
    end
  end

  // the reservation's countdowns follow the latest row
  function automatic logic [PortBits-1:0] left(age_t last);
    return latest_valid_q && last >= latest_age_q ? PortBits'(last - latest_age_q + 1'b1) : '0;
  endfunction

  logic latest_ok;

  assign latest_ok = in_busy_q == left(in_last) && out_busy_q == left(out_last) &&
      (!latest_valid_q || (latest_age_q != '0 && latest_age_q <= out_last + 1'b1 &&
      latest_dc_q >= RW_BITS'(MinDc) && OutLast[{latest_kind_q, latest_dc_q}] != '0));

  tc_in_port: assert property (@(posedge clk) disable iff (!rst_n) !accept || in_free);
  tc_out_port: assert property (@(posedge clk) disable iff (!rst_n) !accept || out_free);
  tc_fits: assert property (@(posedge clk) disable iff (!rst_n) fits_ok);
  tc_latest: assert property (@(posedge clk) disable iff (!rst_n) latest_ok);

endmodule

bind kl_cnp_rsv kl_tems_cnp_rsv_props #(.Cfg(Cfg), .Lead(Lead), .PortBits(PortBits)) u_tems_props (.*);
