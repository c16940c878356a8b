`include "sol_assert.svh"

module sol_tracker_lbuf
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input trk_vec_t clear_i,

    // data array read
    input logic       array_valid_i,
    input trk_id_t    array_index_i,
    input logic       array_beat_i,
    input beat_data_t array_data_i,
    input poison_t    array_poison_i,

    // fill, one-hot over the beats of every tracker
    input logic       [TRACKERS-1:0][BEATS-1:0] fill_write_i,
    input beat_data_t                           fill_data_i,
    input poison_t                              fill_poison_i,

    // writeback or snoop data from a core, one-hot over the trackers
    input trk_vec_t   core_write_i,
    input logic       core_beat_i,
    input beat_data_t core_data_i,
    input logic       core_snoop_i,

    // read ports
    input  trk_id_t    [LBUF_PORTS-1:0] rd_index_i,
    input  logic       [LBUF_PORTS-1:0] rd_beat_i,
    output beat_data_t [LBUF_PORTS-1:0] rd_data_o,
    output poison_t    [LBUF_PORTS-1:0] rd_poison_o,

    output logic [TRACKERS-1:0][BEATS-1:0] present_o
);

  // packed so that synthesis keeps the line buffers in flops and never infers a memory
  beat_data_t [TRACKERS-1:0][BEATS-1:0] data_q;
  poison_t    [TRACKERS-1:0][BEATS-1:0] poison_q;
  logic       [TRACKERS-1:0][BEATS-1:0] present_q;
  logic       [TRACKERS-1:0][BEATS-1:0] snooped_q;

  for (genvar t = 0; t < TRACKERS; t++) begin : gen_line
    for (genvar b = 0; b < BEATS; b++) begin : gen_beat
      logic core_hit;
      logic fill_hit;
      logic array_hit;

      // a beat taken from a snoop is newer than the array copy and the fill
      assign core_hit = core_write_i[t] && core_beat_i == b[0];
      assign fill_hit = fill_write_i[t][b] && !snooped_q[t][b];
      assign array_hit = array_valid_i && array_index_i == trk_id_t'(t) &&
          array_beat_i == b[0] && !snooped_q[t][b];

      always_ff @(posedge clk_i) begin
        if (core_hit) begin
          data_q[t][b]   <= core_data_i;
          poison_q[t][b] <= '0;
        end else if (fill_hit) begin
          data_q[t][b]   <= fill_data_i;
          poison_q[t][b] <= fill_poison_i;
        end else if (array_hit) begin
          data_q[t][b]   <= array_data_i;
          poison_q[t][b] <= array_poison_i;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          present_q[t][b] <= 1'b0;
          snooped_q[t][b] <= 1'b0;
        end else begin
          present_q[t][b] <= core_hit || fill_hit || array_hit || (present_q[t][b] && !clear_i[t]);
          snooped_q[t][b] <= (core_hit && core_snoop_i) || (snooped_q[t][b] && !clear_i[t]);
        end
      end
    end
  end

  for (genvar p = 0; p < LBUF_PORTS; p++) begin : gen_read
    assign rd_data_o[p]   = data_q[rd_index_i[p]][rd_beat_i[p]];
    assign rd_poison_o[p] = poison_q[rd_index_i[p]][rd_beat_i[p]];
  end

  assign present_o = present_q;

  // assertions
  for (genvar t = 0; t < TRACKERS; t++) begin : gen_check
    `SOL_ASSERT(core_beat_once,
                core_write_i[t] && !core_snoop_i && !clear_i[t] |-> !present_q[t][core_beat_i],
                clk_i, rst_ni)
    `SOL_ASSERT(snoop_beat_once,
                core_write_i[t] && core_snoop_i && !clear_i[t] |-> !snooped_q[t][core_beat_i],
                clk_i, rst_ni)
  end

endmodule
