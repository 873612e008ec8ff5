[tasks]
order_1
order_2
order_3
order_4
order_5
order_6
order_7
order_8
order_9
order_20
order_21
order_22
order_23
order_24
order_25
order_26
order_27
order_28
order_31
order_32
order_60
order_61
order_62
order_63
order_64
order_65
order_66
order_67
order_100
order_101
order_102
order_103
order_104
order_105
order_106
order_107
order_110
order_111
order_112
order_113
order_114
order_115
order_116
order_117
order_130
order_131
order_132
order_133
order_134
order_135
order_136
order_137
order_cover

[options]
~order_cover: mode prove
~order_cover: depth 1
order_cover: mode cover
order_cover: depth 10

[engines]
~order_cover: smtbmc bitwuzla
order_cover: smtbmc yices

[script]
order_1: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=1 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_2: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=2 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_3: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=3 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_4: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=4 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_5: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=5 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_6: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=6 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_8: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=8 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_9: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=9 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_7: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=7 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_20: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=20 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_21: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=21 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_22: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=22 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_23: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=23 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_24: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=24 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_25: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=25 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_26: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=26 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_27: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=27 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_28: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=28 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_31: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=31 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_32: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=32 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_60: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=60 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_61: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=61 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_62: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=62 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_63: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=63 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_64: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=64 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_65: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=65 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_66: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=66 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_67: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=67 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_100: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=100 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_101: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=101 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_102: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=102 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_103: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=103 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_104: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=104 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_105: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=105 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_106: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=106 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_107: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=107 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_110: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=110 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_111: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=111 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_112: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=112 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_113: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=113 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_114: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=114 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_115: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=115 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_116: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=116 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_117: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=117 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_130: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=130 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_131: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=131 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_132: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=132 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_133: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=133 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_134: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=134 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_135: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=135 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_136: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=136 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_137: read_slang -D REF_SOURCE=0 -D PROVE_GROUP=137 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
prep -top merge_props
~order_cover: cutpoint w:u_merge.pin_room w:u_merge.window_ready
~order_cover: opt_clean

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_window.sv
../../rtl/sgt_merge_pins.sv
../../rtl/sgt_merge.sv
merge_props.sv
