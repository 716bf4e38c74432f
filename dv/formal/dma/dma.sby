[tasks]
outstanding
cover
reads0
reads1
reads2
writes0
writes1
writes2
reads0_full
reads1_full
reads16
reads16_cover
writes
writes_cover

[options]
outstanding: mode prove
outstanding: depth 2
cover: mode cover
cover: depth 20
reads0: mode prove
reads0: depth 1
reads0: timeout 2700
reads1: mode prove
reads1: depth 1
reads1: timeout 2700
reads2: mode prove
reads2: depth 1
reads2: timeout 2700
writes0: mode prove
writes0: depth 1
writes0: timeout 2700
writes1: mode prove
writes1: depth 1
writes1: timeout 2700
writes2: mode prove
writes2: depth 1
writes2: timeout 2700
reads0_full: mode prove
reads0_full: depth 1
reads0_full: timeout 1800
reads1_full: mode prove
reads1_full: depth 1
reads1_full: timeout 1800
reads16: mode bmc
reads16: depth 11
reads16: timeout 1800
reads16_cover: mode cover
reads16_cover: depth 11
writes: mode bmc
writes: depth 12
writes: timeout 1800
writes_cover: mode cover
writes_cover: depth 12

[engines]
outstanding: smtbmc yices
cover: smtbmc yices
reads0: smtbmc bitwuzla
reads1: smtbmc bitwuzla
reads2: smtbmc bitwuzla
writes0: smtbmc bitwuzla
writes1: smtbmc bitwuzla
writes2: smtbmc bitwuzla
reads0_full: smtbmc bitwuzla
reads1_full: smtbmc bitwuzla
reads16: abc bmc3
reads16_cover: smtbmc yices
writes: abc bmc3
writes_cover: smtbmc yices

[script]
outstanding: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_READS=0 -G CHECK_WRITES=0 -G OUTSTANDING_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
cover: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G COVERS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads0: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 -G CHECK_READS=3'b001 -G READ_LEMMAS=3'b001 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads1: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 -G CHECK_READS=3'b010 -G READ_LEMMAS=3'b010 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads2: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 -G CHECK_READS=3'b100 -G READ_LEMMAS=3'b100 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes0: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 -G CHECK_WRITES=3'b001 -G WRITE_LEMMAS=3'b001 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes1: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 -G CHECK_WRITES=3'b010 -G WRITE_LEMMAS=3'b010 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes2: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 -G CHECK_WRITES=3'b100 -G WRITE_LEMMAS=3'b100 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads0_full: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_WRITES=0 -G CHECK_READS=3'b001 -G READ_LEMMAS=3'b001 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads1_full: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_WRITES=0 -G CHECK_READS=3'b010 -G READ_LEMMAS=3'b010 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads16: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads16_cover: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 -G QUEUE_COVERS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes_cover: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 -G QUEUE_COVERS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
setundef -undriven -anyseq
prep -top stn_dma_formal
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/pkg/stn_pkg.sv
rtl/prim/stn_prim_pkg.sv
rtl/prim/stn_ram_2p.sv
rtl/prim/stn_sram_2p_tile.sv
rtl/prim/stn_fifo.sv
rtl/dma/stn_dma_pkg.sv
rtl/dma/stn_dma_buffer.sv
rtl/dma/stn_dma_arbiter.sv
rtl/dma/stn_dma_rd_stream.sv
rtl/dma/stn_dma_wr_stream.sv
rtl/dma/stn_dma.sv
dv/formal/dma/stn_dma_props.sv
dv/formal/dma/stn_dma_formal.sv
dv/formal/dma/stn_dma_formal_sram.sv
