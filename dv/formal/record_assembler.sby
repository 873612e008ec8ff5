# Every invariant group of record_assembler_props.sv is asserted in exactly one task. Tasks are listed
# longest first.
[tasks]
order_cover
order_10
order_next_a
order_next_b
order_next_c
order_next_d
order_inside_a
order_inside_b
order_inside_c
order_inside_d
order_first_a
order_first_b
order_first_c
order_first_d
order_1
order_write
order_state

[options]
~order_cover: mode prove
~order_cover: depth 1
order_cover: mode cover
order_cover: depth 14

[engines]
~order_cover: smtbmc bitwuzla
order_cover: smtbmc bitwuzla

[script]
order_10: read_slang -D PROVE_GROUPS=10 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_next_a: read_slang -D PROVE_GROUPS=90,91 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_next_b: read_slang -D PROVE_GROUPS=92,93 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_next_c: read_slang -D PROVE_GROUPS=94,95 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_next_d: read_slang -D PROVE_GROUPS=96,97 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_inside_a: read_slang -D PROVE_GROUPS=70,71 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_inside_b: read_slang -D PROVE_GROUPS=72,73 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_inside_c: read_slang -D PROVE_GROUPS=74,75 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_inside_d: read_slang -D PROVE_GROUPS=76,77 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_first_a: read_slang -D PROVE_GROUPS=80,81 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_first_b: read_slang -D PROVE_GROUPS=82,83 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_first_c: read_slang -D PROVE_GROUPS=84,85 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_first_d: read_slang -D PROVE_GROUPS=86,87 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_1: read_slang -D PROVE_GROUPS=1 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_write: read_slang -D PROVE_GROUPS=2,6 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_state: read_slang -D PROVE_GROUPS=3,4,5,11 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
prep -top record_assembler_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_assembler.sv
invariant.svh
record_assembler_props.sv
