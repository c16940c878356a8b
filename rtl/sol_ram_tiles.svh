// Backdoor of a tiled macro array, included in each macro branch of the RAM wrappers. The
// branch declares WIDTH, ADDR_W, ROWS, COLS, ROW_W, MACRO_W, MACRO_ADDR_W and MACRO_DEPTH.

sol_sim_pkg::macro_store tiles[ROWS][COLS];

function automatic logic [WIDTH-1:0] read_row(logic [ADDR_W-1:0] index);
  sol_sim_pkg::macro_word_t words[COLS];
  logic [WIDTH-1:0] value;
  for (int unsigned c = 0; c < COLS; c++) begin
    words[c] = tiles[ROW_W'(32'(index) >> MACRO_ADDR_W)][c].mem[
        sol_sim_pkg::macro_addr_t'(32'(index) & (MACRO_DEPTH - 1))];
  end
  for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
    value[bit_index] = words[bit_index/MACRO_W][bit_index%MACRO_W];
  end
  return value;
endfunction

task automatic write_row(logic [ADDR_W-1:0] index, logic [WIDTH-1:0] value);
  sol_sim_pkg::macro_word_t words[COLS];
  for (int unsigned c = 0; c < COLS; c++) begin
    words[c] = '0;
  end
  for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
    words[bit_index/MACRO_W][bit_index%MACRO_W] = value[bit_index];
  end
  for (int unsigned c = 0; c < COLS; c++) begin
    tiles[ROW_W'(32'(index) >> MACRO_ADDR_W)][c].mem[
        sol_sim_pkg::macro_addr_t'(32'(index) & (MACRO_DEPTH - 1))] = words[c];
  end
endtask
