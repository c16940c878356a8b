`include "sol_assert.svh"

module sol_maint
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slice_count_e slices_i,

    // command from the register block
    input  logic       cmd_valid_i,
    input  maint_req_t cmd_i,
    output logic       done_o,
    output logic       err_o,

    // internal requests to the slices
    output logic       [NUM_SLICES-1:0] req_valid_o,
    output maint_req_t                  req_o,
    input  logic       [NUM_SLICES-1:0] req_ready_i,
    input  logic       [NUM_SLICES-1:0] done_i,
    input  logic       [NUM_SLICES-1:0] err_i
);

  typedef enum logic [1:0] {
    MAINT_IDLE = 2'd0,
    MAINT_SEND = 2'd1,
    MAINT_WAIT = 2'd2
  } maint_state_e;

  maint_state_e state_q;
  maint_state_e state_d;
  maint_req_t   req_q;
  slice_id_t    slice_q;

  // one command by address at a time, sent to the home slice of its line
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MAINT_IDLE: if (cmd_valid_i) state_d = MAINT_SEND;
      MAINT_SEND: if (req_ready_i[slice_q]) state_d = MAINT_WAIT;
      MAINT_WAIT: if (done_i[slice_q]) state_d = MAINT_IDLE;
      default: state_d = MAINT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MAINT_IDLE;
      req_q   <= '0;
      slice_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == MAINT_IDLE && cmd_valid_i) begin
        req_q   <= cmd_i;
        slice_q <= slice_hash(cmd_i.line, slices_i);
      end
    end
  end

  always_comb begin
    req_valid_o = '0;
    req_valid_o[slice_q] = state_q == MAINT_SEND;
  end

  assign req_o  = req_q;
  assign done_o = state_q == MAINT_WAIT && done_i[slice_q];
  assign err_o  = err_i[slice_q];

  `SOL_ASSERT(command_when_idle, cmd_valid_i |-> state_q == MAINT_IDLE, clk_i, rst_ni)
  `SOL_ASSERT(command_known, cmd_valid_i |-> cmd_i.op != MAINT_NONE, clk_i, rst_ni)
  `SOL_ASSERT(ready_when_sent, (req_ready_i & ~req_valid_o) == '0, clk_i, rst_ni)
  `SOL_ASSERT(done_only_when_waiting, state_q != MAINT_WAIT |-> done_i == '0, clk_i, rst_ni)
  `SOL_ASSERT(done_from_home_slice, (done_i & ~(NUM_SLICES'(1) << slice_q)) == '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)

endmodule
