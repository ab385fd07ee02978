// Round-robin pick of the AXI4 manager: the first requester after the last winner, else the first one
module kl_dma_pick
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Clients = 2,
    localparam int unsigned ClientBits = $clog2(Clients)
) (
    input  logic [   Clients-1:0] request,
    input  logic [ClientBits-1:0] last,
    output logic [ClientBits-1:0] winner
);

  typedef logic [ClientBits-1:0] client_t;

  logic found;

  always_comb begin
    winner = last;
    found  = 1'b0;
    for (int unsigned client = 0; client < Clients; client++) begin
      if (request[client] && client_t'(client) > last && !found) begin
        winner = client_t'(client);
        found  = 1'b1;
      end
    end
    for (int unsigned client = 0; client < Clients; client++) begin
      if (request[client] && !found) begin
        winner = client_t'(client);
        found  = 1'b1;
      end
    end
  end

endmodule
