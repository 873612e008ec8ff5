[tasks]
watermark
entries
entries_cover

[options]
watermark: mode prove
watermark: depth 6
entries: mode bmc
entries: depth 12
entries_cover: mode cover
entries_cover: depth 12

[engines]
watermark: smtbmc yices
entries: smtbmc bitwuzla
entries_cover: smtbmc yices

[script]
watermark: read_slang -D PROOF_WATERMARK sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_skew_fifo_gaps.sv sgt_skew_fifo.sv skew_fifo_props.sv --top skew_fifo_props
entries_cover: read_slang -D PROOF_ENTRIES -D COVER sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_skew_fifo_gaps.sv sgt_skew_fifo.sv skew_fifo_props.sv --top skew_fifo_props
entries: read_slang -D PROOF_ENTRIES sgt_pkg.sv sgt_sram_model.sv sgt_sram_1p.sv sgt_skew_fifo_gaps.sv sgt_skew_fifo.sv skew_fifo_props.sv --top skew_fifo_props
prep -top skew_fifo_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_sram_model.sv
../../rtl/sgt_sram_1p.sv
../../rtl/sgt_skew_fifo_gaps.sv
../../rtl/sgt_skew_fifo.sv
skew_fifo_props.sv
dv/checkers/sgt_skew_fifo_pointers.svh ../checkers/sgt_skew_fifo_pointers.svh
