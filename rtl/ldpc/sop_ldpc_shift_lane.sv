// Kept as its own block in synthesis, so that a select fans out to the eight bits of one lane
// and the flow adds no buffers. The value a stage keeps comes in through a port, wired outside
// to the output of the stage before, because the mapper splits every stage of a chain that
// runs inside the block into two cells to shorten it.
// A lane near either end of the vector has fewer stages, or no step into it from below, and
// leaves the selects and sources of the missing ones unread.
/* verilator lint_off UNUSEDSIGNAL */
(* keep_hierarchy *)
module sop_ldpc_shift_lane
  import sop_ldpc_pkg::*;
#(
    parameter  int          DIRECT_STAGES  = 6,
    parameter  logic [15:0] DIRECT_TWICE   = '0,
    parameter  int          WRAPPED_STAGES = 5,
    parameter  logic [15:0] WRAPPED_TWICE  = '0,
    parameter  bit          BOTTOM         = 1'b0,
    localparam int          DIRECT_PORTS   = DIRECT_STAGES > 0 ? DIRECT_STAGES : 1,
    localparam int          WRAPPED_PORTS  = WRAPPED_STAGES > 0 ? WRAPPED_STAGES : 1
) (
    input  logic [ DIRECT_PORTS-1:0][APP_W-1:0]            i_direct_own,
    input  logic [ DIRECT_PORTS-1:0][      2:0]            i_direct_select,
    input  logic [ DIRECT_PORTS-1:0][      1:0][APP_W-1:0] i_direct_source,
    output logic [ DIRECT_PORTS-1:0][APP_W-1:0]            o_direct,
    input  logic [WRAPPED_PORTS-1:0][APP_W-1:0]            i_wrapped_own,
    input  logic [WRAPPED_PORTS-1:0][      2:0]            i_wrapped_select,
    input  logic [WRAPPED_PORTS-1:0][      1:0][APP_W-1:0] i_wrapped_source,
    output logic [WRAPPED_PORTS-1:0][APP_W-1:0]            o_wrapped,
    input  logic [        APP_W-1:0]                       i_direct_final,
    input  logic [        APP_W-1:0]                       i_wrapped_final,
    input  logic [        APP_W-1:0]                       i_wrapped_below,
    input  logic                                           i_wrap_above,
    input  logic                                           i_wrap_at,
    input  logic                                           i_wrap_low,
    input  logic                                           i_z_above,
    input  logic                                           i_z_at,
    input  logic                                           i_z_low,
    input  logic                                           i_wrapped_stay,
    input  logic                                           i_wrapped_step,
    output logic [        APP_W-1:0]                       o_data
);
  /* verilator lint_on UNUSEDSIGNAL */

  // one stage of one lane, the source two steps away only where it lies inside the vector
  function automatic logic [APP_W-1:0] stage(logic [2:0] select, logic [APP_W-1:0] stay,
                                             logic [1:0][APP_W-1:0] source, logic twice);
    logic [APP_W-1:0] result;

    result = ({APP_W{select[0]}} & stay) | ({APP_W{select[1]}} & source[0]);
    if (twice) result = result | ({APP_W{select[2]}} & source[1]);
    return result;
  endfunction

  // stages
  for (genvar k = 0; k < DIRECT_PORTS; k++) begin : g_direct
    if (k < DIRECT_STAGES) begin : g_stage
      assign o_direct[k] = stage(
          i_direct_select[k], i_direct_own[k], i_direct_source[k], DIRECT_TWICE[k]
      );
    end else begin : g_none
      assign o_direct[k] = '0;
    end
  end

  for (genvar r = 0; r < WRAPPED_PORTS; r++) begin : g_wrapped
    if (r < WRAPPED_STAGES) begin : g_stage
      assign o_wrapped[r] = stage(
          i_wrapped_select[r], i_wrapped_own[r], i_wrapped_source[r], WRAPPED_TWICE[r]
      );
    end else begin : g_none
      assign o_wrapped[r] = '0;
    end
  end

  // merge
  logic direct_lane;
  logic below_z;
  logic wrapped_lane;
  logic wrapped_stay;

  assign direct_lane  = i_wrap_above || i_wrap_at && i_wrap_low;
  assign below_z      = i_z_above || i_z_at && i_z_low;
  assign wrapped_lane = below_z && !direct_lane;
  assign wrapped_stay = wrapped_lane && i_wrapped_stay;

  if (BOTTOM) begin : g_bottom
    assign o_data = ({APP_W{direct_lane}} & i_direct_final) | ({APP_W{wrapped_stay}} & i_wrapped_final);
  end else begin : g_upper
    logic wrapped_step;

    assign wrapped_step = wrapped_lane && i_wrapped_step;
    assign o_data = ({APP_W{direct_lane}} & i_direct_final)
                  | ({APP_W{wrapped_stay}} & i_wrapped_final)
                  | ({APP_W{wrapped_step}} & i_wrapped_below);
  end

endmodule
