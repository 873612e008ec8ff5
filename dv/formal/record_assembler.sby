[tasks]
order_1
order_2
order_3
order_4
order_5
order_6
order_10
order_11
order_70
order_71
order_72
order_73
order_74
order_75
order_76
order_77
order_80
order_81
order_82
order_83
order_84
order_85
order_86
order_87
order_90
order_91
order_92
order_93
order_94
order_95
order_96
order_97
order_cover

[options]
~order_cover: mode prove
~order_cover: depth 1
order_cover: mode cover
order_cover: depth 14

[engines]
~order_cover: smtbmc bitwuzla
order_cover: smtbmc bitwuzla

[script]
order_1: read_slang -D PROVE_GROUPS=1 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_2: read_slang -D PROVE_GROUPS=2 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_3: read_slang -D PROVE_GROUPS=3 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_4: read_slang -D PROVE_GROUPS=4 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_5: read_slang -D PROVE_GROUPS=5 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_6: read_slang -D PROVE_GROUPS=6 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_10: read_slang -D PROVE_GROUPS=10 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_11: read_slang -D PROVE_GROUPS=11 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_70: read_slang -D PROVE_GROUPS=70 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_71: read_slang -D PROVE_GROUPS=71 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_72: read_slang -D PROVE_GROUPS=72 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_73: read_slang -D PROVE_GROUPS=73 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_74: read_slang -D PROVE_GROUPS=74 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_75: read_slang -D PROVE_GROUPS=75 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_76: read_slang -D PROVE_GROUPS=76 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_77: read_slang -D PROVE_GROUPS=77 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_80: read_slang -D PROVE_GROUPS=80 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_81: read_slang -D PROVE_GROUPS=81 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_82: read_slang -D PROVE_GROUPS=82 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_83: read_slang -D PROVE_GROUPS=83 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_84: read_slang -D PROVE_GROUPS=84 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_85: read_slang -D PROVE_GROUPS=85 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_86: read_slang -D PROVE_GROUPS=86 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_87: read_slang -D PROVE_GROUPS=87 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_90: read_slang -D PROVE_GROUPS=90 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_91: read_slang -D PROVE_GROUPS=91 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_92: read_slang -D PROVE_GROUPS=92 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_93: read_slang -D PROVE_GROUPS=93 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_94: read_slang -D PROVE_GROUPS=94 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_95: read_slang -D PROVE_GROUPS=95 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_96: read_slang -D PROVE_GROUPS=96 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_97: read_slang -D PROVE_GROUPS=97 sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_record_pkg.sv sgt_record_assembler.sv record_assembler_props.sv --top record_assembler_props
prep -top record_assembler_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_record_pkg.sv
../../rtl/sgt_record_assembler.sv
invariant.svh
record_assembler_props.sv
