[tasks]
outstanding
cover
reads16
writes
reads
reads16_prove
writes_prove

[options]
outstanding: mode prove
outstanding: depth 2
cover: mode cover
cover: depth 20
reads: mode prove
reads: depth 1
reads: timeout 1800
writes: mode bmc
writes: depth 11
writes: timeout 900
reads16: mode bmc
reads16: depth 10
reads16: timeout 900
writes_prove: mode prove
writes_prove: depth 2
writes_prove: timeout 1800
reads16_prove: mode prove
reads16_prove: depth 2
reads16_prove: timeout 1800

[engines]
outstanding: smtbmc yices
cover: smtbmc yices
reads16: smtbmc yices
reads: smtbmc bitwuzla
writes: smtbmc yices
reads16_prove: smtbmc bitwuzla
writes_prove: smtbmc bitwuzla

[script]
outstanding: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_READS=0 -G CHECK_WRITES=0 -G OUTSTANDING_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
cover: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G COVERS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_WRITES=0 -G CHECK_DATA=0 -G READ_LEMMAS=3'b111 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes_prove: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G SMALL_READS=1 -G CHECK_READS=0 -G WRITE_LEMMAS=3'b111 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads16: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads16_prove: read_slang -DSYNTHESIS -DFORMAL -G CHECK_WRITES=0 -G READ_LEMMAS=3'b111 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_sram_2p_tile.sv stn_dma_formal_sram.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
prep -top stn_dma_formal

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
