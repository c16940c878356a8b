// proof tops at the widths the design uses, kept together in one file
/* verilator lint_off DECLFILENAME */

module fv_secded_data (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::WORD_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::DATA_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::WORD_W),
      .ECC_W (sol_pkg::DATA_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_secded_tag (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::TAG_ENTRY_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::TAG_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::TAG_ENTRY_W),
      .ECC_W (sol_pkg::TAG_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_secded_dir (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::DIR_ENTRY_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::DIR_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::DIR_ENTRY_W),
      .ECC_W (sol_pkg::DIR_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_fifo_registered (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);
  fv_fifo #(
      .DEPTH(3),
      .FALL_THROUGH(1'b0)
  ) u_check (
      .*
  );
endmodule

module fv_fifo_fall_through (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);
  fv_fifo #(
      .DEPTH(4),
      .FALL_THROUGH(1'b1)
  ) u_check (
      .*
  );
endmodule

module fv_rr_arb_5 (
    input logic clk_i,
    input logic rst_ni,
    input logic [4:0] req_i,
    input logic advance_i
);
  fv_rr_arb #(
      .N(5)
  ) u_check (
      .*
  );
endmodule

module fv_tagpipe_lock_10 (
    input logic clk_i,
    input logic rst_ni,
    input logic query_valid_i,
    input sol_pkg::set_t query_set_i,
    input sol_pkg::tp_op_e query_op_i,
    input sol_pkg::tp_src_e query_src_i,
    input sol_pkg::place_mode_e query_place_i,
    input logic slot_hold_i,
    input sol_pkg::way_rec_t [2:0] reserve_i,
    input sol_pkg::reloc_skip_t [1:0] skip_i,
    input logic take_llc_i,
    input logic take_dir_i,
    input logic [3:0] take_record_i,
    input sol_pkg::way_t take_way_i,
    input sol_pkg::dir_way_t take_dir_way_i,
    input logic [9:0] drop_llc_i,
    input logic [9:0] drop_dir_i,
    input sol_pkg::set_t watch_set_i,
    input sol_pkg::way_t watch_way_i,
    input sol_pkg::dir_way_t watch_dir_way_i
);
  fv_tagpipe_lock #(
      .RECORDS (10),
      .RESERVES(3),
      .SKIPS   (2)
  ) u_check (
      .*
  );
endmodule

module fv_ingress_credit_full (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::NUM_CORES-1:0][sol_pkg::NUM_SLICES-1:0] req_valid_i,
    input sol_pkg::slc_req_t [sol_pkg::NUM_CORES-1:0][sol_pkg::NUM_SLICES-1:0] req_i,
    input logic [sol_pkg::NUM_SLICES-1:0] credit_i,
    input logic [sol_pkg::NUM_SLICES-1:0] evict_credit_i
);
  fv_ingress_credit u_check (.*);
endmodule

module fv_ingress_port_zero (
    input logic clk_i,
    input logic rst_ni,
    input sol_pkg::slice_count_e slices_i,
    input logic init_done_i,
    input logic hold_i,
    input logic core_req_valid_i,
    input sol_pkg::core_req_t core_req_i,
    input logic core_wdata_valid_i,
    input sol_pkg::core_wdata_t core_wdata_i,
    input logic core_snprsp_valid_i,
    input sol_pkg::core_snprsp_t core_snprsp_i,
    input logic [sol_pkg::NUM_SLICES-1:0] read_open_i,
    input logic [sol_pkg::NUM_SLICES-1:0] credit_open_i,
    input logic [sol_pkg::NUM_SLICES-1:0] req_taken_i,
    input logic wdata_taken_i,
    input logic snprsp_taken_i
);
  fv_ingress_port u_check (.*);
endmodule

module fv_tracker_cam_full (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input sol_pkg::trk_id_t alloc_index_i,
    input logic [1:0] alloc_line_i,
    input sol_pkg::trk_vec_t free_i,
    input sol_pkg::trk_id_t watch_first_i,
    input sol_pkg::trk_id_t watch_second_i
);
  fv_tracker_cam #(
      .LINE_BITS(2)
  ) u_check (
      .*
  );
endmodule

module fv_reloc_bitmap_sets (
    input logic clk_i,
    input logic rst_ni,
    input logic fill_i,
    input logic bit_valid_i,
    input sol_pkg::set_t bit_set_i,
    input logic bit_value_i,
    input logic search_valid_i,
    input sol_pkg::slot_id_t search_slot_i,
    input sol_pkg::set_t search_home_i,
    input sol_pkg::set_t watch_set_i
);
  fv_reloc_bitmap u_check (.*);
endmodule

module fv_tracker_cam_four (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input sol_pkg::trk_id_t alloc_index_i,
    input logic [1:0] alloc_line_i,
    input sol_pkg::trk_vec_t free_i,
    input sol_pkg::trk_id_t watch_first_i,
    input sol_pkg::trk_id_t watch_second_i
);
  fv_tracker_cam #(
      .LINE_BITS(2),
      .USED     (4)
  ) u_check (
      .*
  );
endmodule
