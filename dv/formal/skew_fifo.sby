[tasks]
watermark

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
watermark: read_slang -D PROOF_WATERMARK sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_skew_fifo_gaps.sv sgt_skew_fifo.sv skew_fifo_props.sv --top skew_fifo_props
prep -top skew_fifo_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_skew_fifo_gaps.sv
../../rtl/sgt_skew_fifo.sv
skew_fifo_props.sv
