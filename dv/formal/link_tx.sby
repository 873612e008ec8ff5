[tasks]
framing
token
queue
queue_cover

[options]
framing: mode prove
framing: depth 4
token: mode prove
token: depth 4
queue: mode bmc
queue: depth 12
queue_cover: mode cover
queue_cover: depth 12

[engines]
framing: smtbmc yices
token: smtbmc bitwuzla
queue: smtbmc yices
queue_cover: smtbmc yices

[script]
token: read_slang -D PROOF_TOKEN -D PROOF_FRAMING -D FRAMING_HELPERS -D TOKEN_HELPERS -D ASSUME_FRAMING sgt_pkg.sv sgt_crc32.sv sgt_link_tx.sv link_tx_props.sv --top link_tx_props
framing: read_slang -D PROOF_FRAMING -D FRAMING_HELPERS sgt_pkg.sv sgt_crc32.sv sgt_link_tx.sv link_tx_props.sv --top link_tx_props
queue_cover: read_slang -D PROOF_QUEUE -D PROOF_TOKEN -D COVER sgt_pkg.sv sgt_crc32.sv sgt_link_tx.sv link_tx_props.sv --top link_tx_props
queue: read_slang -D PROOF_QUEUE -D PROOF_TOKEN sgt_pkg.sv sgt_crc32.sv sgt_link_tx.sv link_tx_props.sv --top link_tx_props
prep -top link_tx_props

[files]
../../rtl/sgt_pkg.sv
../../rtl/sgt_crc32.sv
../../rtl/sgt_link_tx.sv
link_tx_props.sv
