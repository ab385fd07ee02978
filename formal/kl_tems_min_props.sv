// Proof checks on the T-EMS minima table for one watched eta, bound into kl_tems_min
module kl_tems_min_props
  import kl_pkg::*;
  import kl_tems_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input kl_tems_cmd_t                                  cmd,
    input kl_pair_t                                      in_pair,
    input kl_tems_table_t                                table_next,
    input kl_sym_t                                       z_edge_q,
    input logic                                          read_valid_q,
    input logic                                          read_last_q,
    input kl_sym_t                                       read_eta_q,
    input kl_tems_deviation_t                            read_new_q,
    input logic                                          write_valid_q,
    input logic                                          write_last_q,
    input kl_sym_t                                       write_eta_q,
    input kl_tems_deviation_t                            write_new_q,
    input kl_tems_minima_t                               write_old_q,
    input logic               [DEVIATIONS:1][       1:0] count_q,
    input kl_tems_deviation_t [DEVIATIONS:1][MINIMA-1:0] entry_q
);

  typedef struct packed {
    logic               valid;
    logic               last;
    kl_sym_t            eta;
    kl_tems_deviation_t dev;
  } stage_t;

  // watched eta, chosen freely during reset
  kl_sym_t watch_seed;
  kl_sym_t watch;

  // the proof job turns watch_seed into a free input
  assign watch_seed = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= watch_seed;
    end
  end

  // input rows: edge 0 beat 0 opens a row, then every beat in order up to the last
  logic row_open_q;
  logic [RW_BITS+BEAT_BITS-1:0] next_q;
  logic [RW_BITS+BEAT_BITS-1:0] index;
  logic beat_ok;
  logic last_ok;

  assign index = {cmd.in_edge, cmd.in_beat};
  assign beat_ok = row_open_q ? cmd.in_valid && index == next_q : !cmd.in_valid || index == '0;
  assign last_ok = !cmd.in_valid || (cmd.in_last ? cmd.in_beat == BEAT_BITS'(MSG_LEN - 1)
      && cmd.in_edge >= RW_BITS'(2) : index != {RW_BITS'(MAX_RW - 1), BEAT_BITS'(MSG_LEN - 1)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
      next_q <= '0;
    end else if (cmd.in_valid) begin
      row_open_q <= !cmd.in_last;
      next_q <= cmd.in_last ? '0 : index + 1'b1;
    end
  end

  // deviations in flight, delayed like the table's read and write
  kl_sym_t z_q;
  logic z_seen_q;
  stage_t beat;
  stage_t read_q;
  stage_t write_q;

  assign beat = '{
      valid: cmd.in_valid && cmd.in_beat != '0,
      last: cmd.in_valid && cmd.in_last,
      eta: in_pair.sym ^ z_q,
      dev: '{cost: in_pair.cost, edge_idx: cmd.in_edge}
  };

  always_ff @(posedge clk) begin
    if (cmd.in_valid && cmd.in_beat == '0) begin
      z_q <= in_pair.sym;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_seen_q <= 1'b0;
      read_q <= '0;
      write_q <= '0;
    end else begin
      z_seen_q <= z_seen_q || (cmd.in_valid && cmd.in_beat == '0);
      read_q <= beat;
      write_q <= read_q;
    end
  end

  // latest edge with a deviation of the watched eta, at the input and in the table
  logic input_hit;
  logic read_hit;
  logic write_hit;
  logic input_seen_q;
  kl_tems_edge_t input_edge_q;
  logic [1:0] count_ref_q;
  logic [1:0] count_ref;
  kl_tems_edge_t top_edge_q;

  assign input_hit = beat.valid && beat.eta == watch;
  assign read_hit = read_q.valid && read_q.eta == watch;
  assign write_hit = write_q.valid && write_q.eta == watch;
  assign count_ref = write_hit && count_ref_q != 2'(MINIMA) ? count_ref_q + 1'b1 : count_ref_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_seen_q <= 1'b0;
      input_edge_q <= '0;
      count_ref_q <= '0;
      top_edge_q <= '0;
    end else begin
      if (cmd.in_valid && index == '0) begin
        input_seen_q <= 1'b0;
      end else if (input_hit) begin
        input_seen_q <= 1'b1;
        input_edge_q <= cmd.in_edge;
      end
      count_ref_q <= write_q.last ? '0 : count_ref;
      if (write_q.last) begin
        top_edge_q <= '0;
      end else if (write_hit) begin
        top_edge_q <= write_q.dev.edge_idx;
      end
    end
  end

  // the table entry of the watched eta after this cycle's write
  kl_tems_minima_t minima;
  kl_tems_minima_t minima_q;
  logic order_ok;
  logic edges_ok;
  logic top_ok;

  assign minima = table_next[watch];
  assign minima_q = '{count: count_q[watch], entry: entry_q[watch]};

  always_comb begin
    order_ok = 1'b1;
    edges_ok = 1'b1;
    top_ok = 1'b1;
    for (int first = 0; first < MINIMA; first++) begin
      if (32'(minima_q.count) > first && minima_q.entry[first].edge_idx > top_edge_q) top_ok = 1'b0;
      for (int second = first + 1; second < MINIMA; second++) begin
        if (32'(minima.count) > second) begin
          if (minima.entry[first].edge_idx == minima.entry[second].edge_idx) edges_ok = 1'b0;
          if (second == first + 1 && {minima.entry[first].cost, minima.entry[first].edge_idx}
              >= {minima.entry[second].cost, minima.entry[second].edge_idx}) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  env_watch: assume property (@(posedge clk) disable iff (!rst_n) watch != '0);
  env_rows: assume property (@(posedge clk) disable iff (!rst_n) beat_ok && last_ok);
  env_handover: assume property (@(posedge clk) disable iff (!rst_n) cmd.scan_load == write_q.last);
  env_deviation: assume property (@(posedge clk) disable iff (!rst_n) !beat.valid || beat.eta != '0);
  env_distinct: assume property (@(posedge clk) disable iff (!rst_n)
      !input_hit || !input_seen_q || input_edge_q != cmd.in_edge);

  tm_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  tm_edges: assert property (@(posedge clk) disable iff (!rst_n) edges_ok);
  tm_count: assert property (@(posedge clk) disable iff (!rst_n) minima.count == count_ref);

  // invariants that make the checks inductive
  tl_z: assert property (@(posedge clk) disable iff (!rst_n) !z_seen_q || z_edge_q == z_q);
  tl_read: assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q == read_q.valid && read_last_q == read_q.last
      && (!read_q.valid || (read_eta_q == read_q.eta && read_new_q == read_q.dev)));
  tl_write: assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q == write_q.valid && write_last_q == write_q.last
      && (!write_q.valid || (write_eta_q == write_q.eta && write_new_q == write_q.dev)));
  tl_old: assert property (@(posedge clk) disable iff (!rst_n) !write_hit || write_old_q == minima_q);
  tl_count: assert property (@(posedge clk) disable iff (!rst_n) minima_q.count == count_ref_q);
  tl_top: assert property (@(posedge clk) disable iff (!rst_n) top_ok);
  tl_write_edge: assert property (@(posedge clk) disable iff (!rst_n)
      !write_hit || count_ref_q == '0 || top_edge_q < write_q.dev.edge_idx);
  tl_read_edge: assert property (@(posedge clk) disable iff (!rst_n)
      !read_hit || ((count_ref_q == '0 || top_edge_q < read_q.dev.edge_idx)
      && !write_hit));
  tl_input_read: assert property (@(posedge clk) disable iff (!rst_n)
      !read_hit || (input_seen_q && read_q.dev.edge_idx == input_edge_q));
  tl_input_write: assert property (@(posedge clk) disable iff (!rst_n)
      !write_hit || write_q.last || (input_seen_q && write_q.dev.edge_idx <= input_edge_q));
  tl_input_top: assert property (@(posedge clk) disable iff (!rst_n)
      count_ref_q == '0 || write_q.last || (input_seen_q && top_edge_q <= input_edge_q));
  tl_row: assert property (@(posedge clk) disable iff (!rst_n)
      row_open_q || read_q.last || ((!read_q.valid || read_q.last) && (write_q.last
      || (!write_q.valid && count_ref_q == '0))));
  tl_row_end: assert property (@(posedge clk) disable iff (!rst_n)
      (!read_q.last || !row_open_q) && (!write_q.last || !read_q.valid)
      && next_q < {RW_BITS'(MAX_RW), BEAT_BITS'(0)});
  tl_read_next: assert property (@(posedge clk) disable iff (!rst_n)
      !read_q.valid || !row_open_q || next_q[BEAT_BITS-1:0] == '0
      || read_q.dev.edge_idx == next_q[RW_BITS+BEAT_BITS-1:BEAT_BITS]);
  tl_input_edge: assert property (@(posedge clk) disable iff (!rst_n)
      !row_open_q || !input_seen_q || {input_edge_q, BEAT_BITS'(0)} < next_q);

endmodule

bind kl_tems_min kl_tems_min_props u_props (.*);
