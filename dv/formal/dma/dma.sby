[tasks]
outstanding
cover
reads0
reads1
reads2
writes0
writes1
writes2
reads
writes

[options]
outstanding: mode prove
outstanding: depth 2
cover: mode cover
cover: depth 20
reads: mode prove
reads: depth 1
reads: timeout 1800
writes: mode prove
writes: depth 1
writes: timeout 1800
reads0: mode prove
reads0: depth 2
reads0: timeout 900
reads1: mode prove
reads1: depth 2
reads1: timeout 900
reads2: mode prove
reads2: depth 2
reads2: timeout 900
writes0: mode prove
writes0: depth 2
writes0: timeout 900
writes1: mode prove
writes1: depth 2
writes1: timeout 900
writes2: mode prove
writes2: depth 2
writes2: timeout 900

[engines]
outstanding: smtbmc yices
cover: smtbmc yices
reads0: smtbmc bitwuzla
reads1: smtbmc bitwuzla
reads2: smtbmc bitwuzla
writes0: smtbmc bitwuzla
writes1: smtbmc bitwuzla
writes2: smtbmc bitwuzla
reads: smtbmc bitwuzla
writes: smtbmc bitwuzla

[script]
outstanding: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_READS=0 -G CHECK_WRITES=0 -G OUTSTANDING_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
cover: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G COVERS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_WRITES=0 -G CHECK_DATA=0 -G READ_LEMMAS=3'b111 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes: read_slang -DSYNTHESIS -DFORMAL -G FULL_SIZE=1 -G CHECK_READS=0 -G WRITE_LEMMAS=3'b111 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads0: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=3'b001 -G CHECK_WRITES=0 -G RD_LIVE=3'b011 -G WR_LIVE=0 -G READ_LEMMAS=3'b011 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads1: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=3'b010 -G CHECK_WRITES=0 -G RD_LIVE=3'b110 -G WR_LIVE=0 -G READ_LEMMAS=3'b110 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
reads2: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=3'b100 -G CHECK_WRITES=0 -G RD_LIVE=3'b101 -G WR_LIVE=0 -G READ_LEMMAS=3'b101 -G DATA_LEMMAS=1 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes0: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=0 -G CHECK_WRITES=3'b001 -G RD_LIVE=0 -G WR_LIVE=3'b011 -G WRITE_LEMMAS=3'b011 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes1: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=0 -G CHECK_WRITES=3'b010 -G RD_LIVE=0 -G WR_LIVE=3'b110 -G WRITE_LEMMAS=3'b110 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
writes2: read_slang -DSYNTHESIS -DFORMAL -G CHECK_READS=0 -G CHECK_WRITES=3'b100 -G RD_LIVE=0 -G WR_LIVE=3'b101 -G WRITE_LEMMAS=3'b101 stn_pkg.sv stn_prim_pkg.sv stn_ram_2p.sv stn_fifo.sv stn_dma_pkg.sv stn_dma_buffer.sv stn_dma_arbiter.sv stn_dma_rd_stream.sv stn_dma_wr_stream.sv stn_dma.sv stn_dma_props.sv stn_dma_formal.sv --top stn_dma_formal
prep -top stn_dma_formal

[files]
rtl/pkg/stn_pkg.sv
rtl/prim/stn_prim_pkg.sv
rtl/prim/stn_ram_2p.sv
rtl/prim/stn_fifo.sv
rtl/dma/stn_dma_pkg.sv
rtl/dma/stn_dma_buffer.sv
rtl/dma/stn_dma_arbiter.sv
rtl/dma/stn_dma_rd_stream.sv
rtl/dma/stn_dma_wr_stream.sv
rtl/dma/stn_dma.sv
dv/formal/dma/stn_dma_props.sv
dv/formal/dma/stn_dma_formal.sv
