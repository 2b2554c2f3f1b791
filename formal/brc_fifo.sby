[tasks]
depth2 depth3 depth4 depth5 depth8: pdr
depth32: induction
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 16
induction: depth 2

[engines]
pdr: abc pdr
induction: smtbmc yices
cover: smtbmc yices

[script]
depth2: read_slang -G WIDTH=2 -G DEPTH=2 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
depth3: read_slang -G WIDTH=2 -G DEPTH=3 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
depth4: read_slang -G WIDTH=2 -G DEPTH=4 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
depth5: read_slang -G WIDTH=2 -G DEPTH=5 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
depth8: read_slang -G WIDTH=2 -G DEPTH=8 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
depth32: read_slang -G WIDTH=2 -G DEPTH=32 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
cover: read_slang -G WIDTH=2 -G DEPTH=4 --top brc_fifo_formal brc_fifo.v brc_fifo_formal.sv
prep -top brc_fifo_formal
memory_map
select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
rtl/lib/brc_fifo.v
formal/brc_fifo_formal.sv
