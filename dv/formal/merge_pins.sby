[tasks]
tags
tags_any_latency
tags_cover

[options]
tags: mode prove
tags: depth 1
tags_any_latency: mode prove
tags_any_latency: depth 1
tags_cover: mode cover
tags_cover: depth 36

[engines]
smtbmc yices

[script]
tags: read_slang sgt_pkg.sv sgt_merge_pins.sv merge_pins_props.sv --top merge_pins_props
tags_any_latency: read_slang -D ANY_LATENCY sgt_pkg.sv sgt_merge_pins.sv merge_pins_props.sv --top merge_pins_props
tags_cover: read_slang -D COVER sgt_pkg.sv sgt_merge_pins.sv merge_pins_props.sv --top merge_pins_props
prep -top merge_pins_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_pins.sv
merge_pins_props.sv
