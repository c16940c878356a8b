+incdir+rtl
rtl/sol_pkg.sv
rtl/sol_secded_pkg.sv
rtl/sol_rst_sync.sv
rtl/sol_fifo.sv
rtl/sol_rr_arb.sv
rtl/sol_ram_1p.sv
rtl/sol_ram_1r1w.sv
rtl/sol_secded_enc.sv
rtl/sol_secded_dec.sv
rtl/sol_tag_ecc_enc.sv
rtl/sol_tag_ecc_dec.sv
rtl/sol_dir_ecc_enc.sv
rtl/sol_dir_ecc_dec.sv
rtl/sol_data_ecc_enc.sv
rtl/sol_data_ecc_dec.sv
