[tasks]
order
time
cover

[options]
order: mode bmc
order: depth 11
time: mode bmc
time: depth 12
cover: mode cover
cover: depth 16
timeout 1200

[engines]
order: abc bmc3
time: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --ignore-assertions af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_fifo.sv af_deskew.sv af_deskew_formal_ports.sv -G DEPTH=2 -G TAG_BITS=7 -G DATA_BITS=4 -G STAMP_BITS=1 --top af_deskew_formal_ports
order: read_slang -D FORMAL -G CHECK_TIME=0 -G COVER=0 af_pkg.sv af_deskew_formal.sv --top af_deskew_formal
time: read_slang -D FORMAL -G CHECK_ORDER=0 -G COVER=0 af_pkg.sv af_deskew_formal.sv --top af_deskew_formal
cover: read_slang -D FORMAL -G CHECK_ORDER=0 -G CHECK_TIME=0 af_pkg.sv af_deskew_formal.sv --top af_deskew_formal
prep -top af_deskew_formal
memory_map
opt -fast

[files]
../../rtl/af_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/af_ram_1r1w.sv
../../rtl/af_fifo.sv
../../rtl/af_deskew.sv
af_deskew_formal_ports.sv
af_deskew_formal.sv
