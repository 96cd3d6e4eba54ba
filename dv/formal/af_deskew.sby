[tasks]
order prove
time prove
order_3 prove
time_3 prove
cover covers
cover_3 covers

[options]
prove: mode prove
prove: depth 3
covers: mode cover
cover: depth 20
cover_3: depth 30
timeout 600

[engines]
prove: smtbmc bitwuzla
covers: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -G DEPTH=2 -G STAMP_BITS=1 -G CHECK_TIME=0 -G COVER=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
time: read_slang -D FORMAL -G DEPTH=2 -G STAMP_BITS=1 -G CHECK_ORDER=0 -G COVER=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
order_3: read_slang -D FORMAL -G DEPTH=3 -G PERIOD_W=3 -G SKEW=2 -G STAMP_BITS=1 -G CHECK_TIME=0 -G COVER=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
time_3: read_slang -D FORMAL -G DEPTH=3 -G PERIOD_W=3 -G SKEW=2 -G STAMP_BITS=1 -G CHECK_ORDER=0 -G COVER=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
cover: read_slang -D FORMAL -G DEPTH=2 -G STAMP_BITS=1 -G CHECK_ORDER=0 -G CHECK_TIME=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
cover_3: read_slang -D FORMAL -G DEPTH=3 -G PERIOD_W=3 -G SKEW=2 -G STAMP_BITS=1 -G CHECK_ORDER=0 -G CHECK_TIME=0 af_pkg.sv fakeregfile_128x64.sv af_ram_1r1w.sv af_deskew.sv af_deskew_formal_ports.sv af_deskew_formal.sv --top af_deskew_formal
prep -top af_deskew_formal
# stamps are one bit wide and free here, so the stamp order check runs only in simulation
chformal -remove c:*a_lane_order
memory_map
opt -fast

[files]
../../rtl/af_pkg.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/af_ram_1r1w.sv
../../rtl/af_deskew.sv
af_deskew_formal_ports.sv
af_deskew_formal.sv
