// Input phase of the T-EMS engine. Every beat but the first of an edge is a deviation
// eta = sym XOR z_j, inserted into the three minima of eta by a read-modify-write over two
// cycles, and two updates of one eta are always two beats apart. The table goes to the
// extra column with the row's last write and is cleared in the same cycle.
module kl_tems_min
  import kl_pkg::*;
  import kl_tems_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the input phase uses only its own fields of the command
    input  kl_tems_cmd_t                cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_pair_t                    in_pair,
    output kl_tems_table_t              table_next,
    output kl_sym_t        [MAX_RW-1:0] z,
    output kl_sym_t                     beta
);

  kl_sym_t z_edge_q;
  kl_sym_t [MAX_RW-1:0] z_q;
  kl_sym_t beta_q;

  logic read_valid_q;
  logic read_last_q;
  kl_sym_t read_eta_q;
  kl_tems_deviation_t read_new_q;

  logic write_valid_q;
  logic write_last_q;
  kl_sym_t write_eta_q;
  kl_tems_deviation_t write_new_q;
  kl_tems_minima_t write_old_q;

  logic [DEVIATIONS:1][1:0] count_q;
  kl_tems_deviation_t [DEVIATIONS:1][MINIMA-1:0] entry_q;

  kl_tems_minima_t read_minima;
  kl_tems_minima_t inserted;

  // z of each edge and beta
  always_ff @(posedge clk) begin
    if (cmd.in_valid && cmd.in_beat == '0) begin
      z_edge_q <= in_pair.sym;
      if (cmd.in_edge < kl_tems_edge_t'(MAX_RW)) z_q[cmd.in_edge] <= in_pair.sym;
      beta_q <= cmd.in_edge == '0 ? in_pair.sym : beta_q ^ in_pair.sym;
    end
  end

  assign z = z_q;
  assign beta = beta_q;

  // deviation of the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= cmd.in_valid && cmd.in_beat != '0;
      read_last_q  <= cmd.in_valid && cmd.in_last;
    end
  end

  // Held while the engine is idle, so EMS traffic on the shared input does not toggle it
  always_ff @(posedge clk) begin
    if (cmd.in_valid) begin
      read_eta_q <= in_pair.sym ^ z_edge_q;
      read_new_q.cost <= in_pair.cost;
      read_new_q.edge_idx <= cmd.in_edge;
    end
  end

  // read
  always_comb begin
    read_minima = '0;
    for (int eta = 1; eta <= DEVIATIONS; eta++) begin
      if (read_eta_q == kl_sym_t'(eta)) begin
        read_minima.count = count_q[eta];
        read_minima.entry = entry_q[eta];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_last_q  <= 1'b0;
    end else begin
      write_valid_q <= read_valid_q;
      write_last_q  <= read_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      write_eta_q <= read_eta_q;
      write_new_q <= read_new_q;
      write_old_q <= read_minima;
    end
  end

  // Insert after every entry of equal cost, since the edges of a row arrive in ascending order
  always_comb begin
    logic [MINIMA-1:0] ahead;
    inserted = write_old_q;
    for (int position = 0; position < MINIMA; position++) begin
      ahead[position] = 32'(write_old_q.count) > position &&
          write_old_q.entry[position].cost <= write_new_q.cost;
    end
    for (int position = 0; position < MINIMA; position++) begin
      if (!ahead[position]) begin
        inserted.entry[position] = position == 0 || ahead[position-1] ? write_new_q
            : write_old_q.entry[position-1];
      end
    end
    if (write_old_q.count != 2'(MINIMA)) inserted.count = write_old_q.count + 1'b1;
  end

  // table write
  always_comb begin
    table_next[0] = '0;
    for (int eta = 1; eta <= DEVIATIONS; eta++) begin
      table_next[eta].count = count_q[eta];
      table_next[eta].entry = entry_q[eta];
      if (write_valid_q && write_eta_q == kl_sym_t'(eta)) table_next[eta] = inserted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (cmd.scan_load) begin
      count_q <= '0;
    end else begin
      for (int eta = 1; eta <= DEVIATIONS; eta++) begin
        count_q[eta] <= table_next[eta].count;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int eta = 1; eta <= DEVIATIONS; eta++) begin
      if (write_valid_q && write_eta_q == kl_sym_t'(eta)) entry_q[eta] <= inserted.entry;
    end
  end

`ifndef SYNTHESIS
  // The minima of an eta are in (cost, edge) order and come from different edges
  function automatic logic minima_ok(kl_tems_minima_t minima);
    for (int first = 0; first < MINIMA; first++) begin
      for (int second = first + 1; second < MINIMA; second++) begin
        if (32'(minima.count) > second) begin
          if (minima.entry[first].edge_idx == minima.entry[second].edge_idx) return 1'b0;
          if (second == first + 1 && minima.entry[first] >= minima.entry[second]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // every kept deviation of an eta comes from an earlier edge than the one written now
  function automatic logic edges_before(kl_tems_minima_t minima, kl_tems_edge_t edge_idx);
    for (int index = 0; index < MINIMA; index++) begin
      if (32'(minima.count) > index && minima.entry[index].edge_idx >= edge_idx) return 1'b0;
    end
    return 1'b1;
  endfunction

  // deviations of each eta in the table's row, counted from the input beats
  kl_sym_t check_z_q;
  logic [1:0] check_valid_q;
  logic [1:0] check_last_q;
  kl_sym_t [1:0] check_eta_q;
  logic [DEVIATIONS:1][1:0] check_count_q;

  always_ff @(posedge clk) begin
    if (cmd.in_valid && cmd.in_beat == '0) check_z_q <= in_pair.sym;
    if (cmd.in_valid || check_valid_q[0]) check_eta_q <= {check_eta_q[0], in_pair.sym ^ check_z_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= '0;
      check_last_q  <= '0;
      check_count_q <= '0;
    end else begin
      check_valid_q <= {check_valid_q[0], cmd.in_valid && cmd.in_beat != '0};
      check_last_q  <= {check_last_q[0], cmd.in_valid && cmd.in_last};
      for (int eta = 1; eta <= DEVIATIONS; eta++) begin
        if (check_last_q[1]) begin
          check_count_q[eta] <= '0;
        end else if (check_valid_q[1] && check_eta_q[1] == kl_sym_t'(eta)
            && check_count_q[eta] != 2'(MINIMA)) begin
          check_count_q[eta] <= check_count_q[eta] + 1'b1;
        end
      end
    end
  end

  // The input set (z_edge_q, z_q and beta_q) belongs to a row from its first beat until the
  // extra column copies z and beta at the row's last beat. The sequencer keeps rows apart by
  // its span tables, so we check the registers' own use here as well.
  logic check_input_held_q;
  kl_tems_edge_t check_input_edge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_input_held_q <= 1'b0;
      check_input_edge_q <= '0;
    end else if (cmd.in_valid && cmd.in_last) begin
      check_input_held_q <= 1'b0;
    end else if (cmd.in_valid && cmd.in_beat == '0) begin
      check_input_held_q <= 1'b1;
      check_input_edge_q <= cmd.in_edge;
    end
  end

  /* verilator lint_off SYNCASYNCNET */  // the checks are disabled during the asynchronous reset
  // The checks skip time zero, where a random start state can show a clock edge before the
  // testbench has lowered rst_n.
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) read_valid_q |-> read_eta_q != '0)
  else $error("kl_tems_min: a deviation of 0, the edge's symbols are not distinct");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) write_valid_q |-> edges_before(
      write_old_q, write_new_q.edge_idx
  ))
  else $error("kl_tems_min: deviations of one eta arrived out of edge order");

  // the table goes to the extra column with the row's last write, and no other row writes it then
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) cmd.scan_load |-> write_valid_q && write_last_q)
  else $error("kl_tems_min: minima table handed over away from the row's last write");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) write_last_q |-> cmd.scan_load)
  else $error("kl_tems_min: a row's last deviation was written without a handover");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) write_valid_q |-> minima_ok(
      inserted
  ))
  else $error("kl_tems_min: minima of eta %0d out of order or from one edge", write_eta_q);

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) count_q == check_count_q)
  else $error("kl_tems_min: minima count differs from the row's deviations");

  // input register set
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.in_valid && cmd.in_beat == '0 && cmd.in_edge == '0 |-> !check_input_held_q)
  else $error("kl_tems_min: a row wrote z and beta before the extra column took the previous row's");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.in_valid && cmd.in_beat == '0 && cmd.in_edge != '0 |-> check_input_held_q
      && cmd.in_edge == check_input_edge_q + 1'b1)
  else $error("kl_tems_min: z of edge %0d written outside its row's input", $sampled(cmd.in_edge));

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0)
    cmd.in_valid && cmd.in_last |-> check_input_held_q && cmd.in_edge == check_input_edge_q)
  else $error("kl_tems_min: extra column took z and beta of a row whose input was cut");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
