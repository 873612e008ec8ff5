# Every invariant group of merge_props.sv is asserted in exactly one task, and group 6 is kept apart
# from groups 5 and 8, which it assumes in its own cycle. Tasks are listed longest first.
[tasks]
order_100
order_101
order_102
order_103
order_104
order_105
order_106
order_107
order_7
order_8
order_27
order_times_a
order_times_b
order_after_a
order_after_b
order_after_c
order_same_a
order_same_b
order_before_a
order_before_b
order_before_c
order_before_d
order_fate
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
order_100: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=100 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_101: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=101 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_102: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=102 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_103: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=103 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_104: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=104 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_105: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=105 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_106: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=106 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_107: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=107 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_7: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=7 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_8: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=8 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_27: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=27 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_times_a: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=5,20,21,22,23 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_times_b: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=24,25,26,28,31,32 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_after_a: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=130,131,132,133 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_after_b: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=134,135 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_after_c: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=136,137 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_same_a: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=60,61,62,63 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_same_b: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=64,65,66,67 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_before_a: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=110,111 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_before_b: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=112,113 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_before_c: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=114,115 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_before_d: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=116,117 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_fate: read_slang -D REF_SOURCE=0 -D PROVE_GROUPS=1,2,3,4,6,9 sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
order_cover: read_slang -D COVER sgt_pkg.sv sgt_merge_window.sv sgt_merge_pins.sv sgt_merge.sv merge_props.sv --top merge_props
prep -top merge_props
~order_cover: cutpoint w:u_merge.pin_room w:u_merge.window_ready
~order_cover: opt_clean

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_merge_window.sv
../../rtl/sgt_merge_pins.sv
../../rtl/sgt_merge.sv
invariant.svh
merge_props.sv
