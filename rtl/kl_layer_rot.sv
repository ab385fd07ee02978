// Rotation between the 16 banks and the 16 lanes of a pass
module kl_layer_rot
  import kl_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // Cfg is carried for a uniform module interface
    parameter kl_cfg_t Cfg = KL_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Width = 8,
    parameter bit ToBanks = 1'b0
) (
    input  logic [BEAT_BITS-1:0]            rotation,
    input  logic [    LANES-1:0][Width-1:0] in,
    output logic [    LANES-1:0][Width-1:0] out
);

  // lane l meets bank (l + rotation) mod 16
  for (genvar index = 0; index < LANES; index++) begin : g_out
    logic [BEAT_BITS-1:0] source;
    if (ToBanks) begin : g_to_banks
      assign source = BEAT_BITS'(index) - rotation;
    end else begin : g_to_lanes
      assign source = BEAT_BITS'(index) + rotation;
    end
    assign out[index] = in[source];
  end

endmodule
