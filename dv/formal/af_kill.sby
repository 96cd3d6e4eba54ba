[tasks]
commit prove
origin prove
queue prove
sent prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 400

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions af_pkg.sv af_order_queue.sv af_tx_commit.sv --top af_order_queue --top af_tx_commit
commit: read_slang -D FORMAL -G CHECK_ORIGIN=0 -G CHECK_QUEUE=0 -G CHECK_SENT=0 -G COVER=0 af_pkg.sv af_kill_formal.sv --top af_kill_formal
origin: read_slang -D FORMAL -G CHECK_COMMIT=0 -G CHECK_QUEUE=0 -G CHECK_SENT=0 -G COVER=0 af_pkg.sv af_kill_formal.sv --top af_kill_formal
queue: read_slang -D FORMAL -G CHECK_COMMIT=0 -G CHECK_ORIGIN=0 -G CHECK_SENT=0 -G COVER=0 af_pkg.sv af_kill_formal.sv --top af_kill_formal
sent: read_slang -D FORMAL -G CHECK_COMMIT=0 -G CHECK_ORIGIN=0 -G CHECK_QUEUE=0 -G COVER=0 af_pkg.sv af_kill_formal.sv --top af_kill_formal
cover: read_slang -D FORMAL -G CHECK_COMMIT=0 -G CHECK_ORIGIN=0 -G CHECK_QUEUE=0 -G CHECK_SENT=0 af_pkg.sv af_kill_formal.sv --top af_kill_formal
prep -top af_kill_formal

[files]
../../rtl/af_pkg.sv
../../rtl/af_order_queue.sv
../../rtl/af_tx_commit.sv
af_kill_formal.sv
