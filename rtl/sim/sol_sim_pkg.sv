package sol_sim_pkg;

  localparam int unsigned MACRO_MAX_W = 256;
  localparam int unsigned MACRO_MAX_WORDS = 256;

  typedef logic [MACRO_MAX_W-1:0] macro_word_t;
  typedef logic [$clog2(MACRO_MAX_WORDS)-1:0] macro_addr_t;

  // contents of one macro model, held in an object so that a wrapper can keep a handle per
  // instance for its backdoor
  class macro_store;
    macro_word_t mem[MACRO_MAX_WORDS];
  endclass

endpackage
