[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_free_list_formal.sv --top ame_free_list_formal -G NumHandles=8
prep -top ame_free_list_formal
memory_map

[files]
../rtl/ame_assert.svh
../rtl/ame_pkg.sv
../rtl/ame_ram_sp.sv
../rtl/ame_init_counter.sv
../rtl/ame_fifo.sv
../rtl/ame_order_store.sv
ame_free_list_formal.sv
