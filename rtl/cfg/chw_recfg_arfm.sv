// ARFM level change across all channels: every lane drains its RAA, then
// every lane writes MR8, then the level switches in one cycle
module chw_recfg_arfm #(
    parameter int NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic                    init_req,
    input  logic                    all_open,
    input  logic                    arfm_req,
    input  logic [             1:0] arfm_level,
    input  logic [NUM_CHANNELS-1:0] lane_drained,
    input  logic [NUM_CHANNELS-1:0] lane_written,
    output logic                    arfm_start,
    output logic                    arfm_write,
    output logic                    arfm_commit,
    output logic [             1:0] level_active,
    output logic [             1:0] level_target,
    output logic                    arfm_busy
);

  import chw_recfg_pkg::*;

  arfm_state_e state_q;
  logic pending_q;
  logic commit_q;
  logic [1:0] active_q;
  logic [1:0] pending_level_q;
  logic [1:0] target_q;

  // Initialization writes the level of its request cycle (init_req is high
  // for that cycle only), because every RAA counter is zero then. A LEVEL
  // write after it waits for an ARFM request like one after initialization.
  // The lanes build MR8 from the target for the whole change, so the target
  // is taken only when a change starts. A request that arrives meanwhile
  // waits in the pending level and starts the next change.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ARFM_IDLE;
      pending_q <= 1'b0;
      commit_q <= 1'b0;
      active_q <= '0;
      pending_level_q <= '0;
      target_q <= '0;
    end else begin
      commit_q <= 1'b0;
      if (arfm_req) begin
        pending_q <= 1'b1;
        pending_level_q <= arfm_level;
      end
      if (init_req && !all_open && state_q == ARFM_IDLE) active_q <= arfm_level;

      unique case (state_q)
        ARFM_IDLE: begin
          if (pending_q && all_open && !arfm_req) begin
            state_q   <= ARFM_DRAIN;
            pending_q <= 1'b0;
            target_q  <= pending_level_q;
          end
        end
        ARFM_DRAIN: begin
          if (lane_drained == '1) state_q <= ARFM_WRITE;
        end
        ARFM_WRITE: begin
          if (lane_written == '1) begin
            state_q  <= ARFM_IDLE;
            active_q <= target_q;
            commit_q <= 1'b1;
          end
        end
        default: state_q <= ARFM_IDLE;
      endcase
    end
  end

  assign arfm_start = (state_q != ARFM_IDLE);
  assign arfm_write = (state_q == ARFM_WRITE);
  assign arfm_commit = commit_q;
  assign level_active = active_q;
  assign level_target = target_q;
  assign arfm_busy = pending_q || (state_q != ARFM_IDLE) || commit_q;

endmodule
