package tb_ingress_pkg;

  import sol_pkg::*;

  typedef struct packed {
    logic       traffic;
    logic [7:0] req_percent;
    logic [7:0] writeback_percent;
    logic [7:0] ready_percent;
    logic       stall;
    logic [7:0] dirty_percent;
    logic [7:0] gap_percent;
    logic [7:0] snoop_delay;
    logic       free_run;
    logic       aim;
    slice_id_t  aim_slice;
  } core_knobs_t;

  typedef struct packed {
    logic       hold_credits;
    logic [7:0] credit_percent;
    logic [7:0] offer_percent;
    logic [7:0] withdraw_percent;
    logic [7:0] snoop_percent;
    logic [7:0] response_delay;
    logic       hold_responses;
    core_vec_t  stream;
    logic       stream_rsp;
    logic       sink;
  } slice_knobs_t;

  localparam core_knobs_t CORE_QUIET = '{
      traffic: 1'b0,
      req_percent: 8'd0,
      writeback_percent: 8'd0,
      ready_percent: 8'd100,
      stall: 1'b0,
      dirty_percent: 8'd0,
      gap_percent: 8'd0,
      snoop_delay: 8'd0,
      free_run: 1'b0,
      aim: 1'b0,
      aim_slice: '0
  };

  localparam slice_knobs_t SLICE_QUIET = '{
      hold_credits: 1'b0,
      credit_percent: 8'd100,
      offer_percent: 8'd100,
      withdraw_percent: 8'd0,
      snoop_percent: 8'd0,
      response_delay: 8'd0,
      hold_responses: 1'b0,
      stream: '0,
      stream_rsp: 1'b0,
      sink: 1'b0
  };

  // reference hash, written from the address mapping rule: bit k of the hash is
  // the parity of every line bit whose index is k modulo 3
  function automatic slice_id_t reference_slice(line_t line, slice_count_e count);
    logic [2:0] hash;
    hash = '0;
    for (int unsigned bit_index = 0; bit_index < LINE_W; bit_index++) begin
      hash[bit_index%3] ^= line[bit_index];
    end
    case (count)
      SLICES_4: return slice_id_t'(hash[1:0]);
      SLICES_2: return slice_id_t'(hash[0]);
      default:  return slice_id_t'(hash);
    endcase
  endfunction

  function automatic line_t random_line();
    return line_t'({$urandom(), $urandom()});
  endfunction

  // a random line whose home is the given slice
  function automatic line_t line_for_slice(slice_id_t slice, slice_count_e count);
    line_t line;
    line = random_line();
    line[2:0] = line[2:0] ^ 3'(reference_slice(line, SLICES_8) ^ slice);
    if (reference_slice(line, count) != slice) begin
      $fatal(1, "line_for_slice: slice %0d is not active", slice);
    end
    return line;
  endfunction

  function automatic logic chance(logic [7:0] percent);
    return $urandom_range(99) < 32'(percent);
  endfunction

  function automatic int unsigned random_delay(logic [7:0] limit);
    return $urandom_range(32'(limit));
  endfunction

  function automatic beat_data_t beat_pattern(logic [15:0] source, logic [41:0] key, logic beat,
                                              logic [3:0] kind);
    beat_data_t data;
    for (int unsigned word = 0; word < WORDS; word++) begin
      data[word*WORD_W+:WORD_W] = {source, key[41:0] ^ 42'(word * 42'h155), beat, kind, 1'b1};
    end
    return data;
  endfunction

endpackage
