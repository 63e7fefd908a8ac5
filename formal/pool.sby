[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfh_pool_formal hfh_ram_1r1w.sv hfh_pool_dl_map.sv pool_formal.sv
prep -top hfh_pool_formal
memory_map
opt -fast

[files]
../rtl/hfh_ram_1r1w.sv
../rtl/hfh_pool_dl_map.sv
pool_formal.sv
