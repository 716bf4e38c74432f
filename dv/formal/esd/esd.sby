[tasks]
decide_bmc bitlevel decide bmc
decide_pdr bitlevel decide pdr
vector_bmc bitlevel vector bmc
record_bmc bitlevel record bmc
cover

[options]
decide_bmc: mode bmc
decide_bmc: depth 44
decide_pdr: mode prove
vector_bmc: mode bmc
vector_bmc: depth 44
record_bmc: mode bmc
record_bmc: depth 44
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
pdr: abc pdr
cover: smtbmc yices

[script]
decide: read_slang -G SEG=10 -G CHECK_VECTOR=0 -G CHECK_RECORD=0 -D ESD_FORMAL_WORDS=3 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
vector: read_slang -G SEG=10 -G CHECK_DECIDE=0 -G CHECK_RECORD=0 -D ESD_FORMAL_WORDS=3 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
record: read_slang -G SEG=10 -G CHECK_DECIDE=0 -G CHECK_VECTOR=0 -D ESD_FORMAL_WORDS=3 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
cover: read_slang -G SEG=10 -D ESD_FORMAL_WORDS=3 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
prep -top stn_esd_formal
bitlevel: memory_map
bitlevel: opt_clean
bitlevel: techmap
bitlevel: opt -fast
bitlevel: setundef -anyseq

[files]
stn_pkg.sv
stn_ram_1p_formal.sv
stn_esd.sv
stn_esd_props.sv
stn_esd_formal.sv
