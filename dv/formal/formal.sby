[tasks]
secded_data code
secded_tag code
secded_dir code
fifo_registered sequential
fifo_fall_through sequential
rr_arb sequential

[options]
code: mode bmc
sequential: mode prove
code: depth 1
sequential: depth 12

[engines]
code: smtbmc bitwuzla
sequential: abc pdr

[script]
secded_data: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_data
secded_tag: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_tag
secded_dir: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_dir
fifo_registered: read_slang -DFORMAL -I. sol_pkg.sv sol_fifo.sv fv_fifo.sv fv_tops.sv --top fv_fifo_registered
fifo_fall_through: read_slang -DFORMAL -I. sol_pkg.sv sol_fifo.sv fv_fifo.sv fv_tops.sv --top fv_fifo_fall_through
rr_arb: read_slang -DFORMAL -I. sol_pkg.sv sol_rr_arb.sv fv_rr_arb.sv fv_tops.sv --top fv_rr_arb_5
secded_data: prep -top fv_secded_data
secded_tag: prep -top fv_secded_tag
secded_dir: prep -top fv_secded_dir
fifo_registered: prep -top fv_fifo_registered
fifo_fall_through: prep -top fv_fifo_fall_through
rr_arb: prep -top fv_rr_arb_5

[files]
rtl/sol_assert.svh
rtl/sol_pkg.sv
rtl/sol_secded_pkg.sv
rtl/sol_secded_enc.sv
rtl/sol_secded_dec.sv
rtl/sol_fifo.sv
rtl/sol_rr_arb.sv
dv/formal/fv_secded.sv
dv/formal/fv_fifo.sv
dv/formal/fv_rr_arb.sv
dv/formal/fv_tops.sv
