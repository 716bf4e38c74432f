[tasks]
prove_w10 w10 prove
prove_w20 w20 prove
cover w10

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
w10: read_slang -U SYNTHESIS -G SEG=10 -D ESD_FORMAL_WORDS=3 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
w20: read_slang -U SYNTHESIS -G SEG=20 -D ESD_FORMAL_WORDS=5 stn_pkg.sv stn_ram_1p_formal.sv stn_esd.sv stn_esd_props.sv stn_esd_formal.sv --top stn_esd_formal
prep -top stn_esd_formal
memory_map
opt_clean
setundef -anyseq

[files]
stn_pkg.sv
stn_ram_1p_formal.sv
stn_esd.sv
stn_esd_props.sv
stn_esd_formal.sv
