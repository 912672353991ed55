# Level-list integrity on the real order store and level pool. The harness sends the requests
# of the rest and unlink engines and the iceberg insert, unlink and refresh of the specification,
# one operation at a time and with no assumption. The engines themselves are under proof in
# book_list.sby.

[tasks]
bmc: default
iceberg: default
cover: default

[options]
bmc: mode bmc
bmc: depth 23
iceberg: mode bmc
iceberg: depth 28
cover: mode cover
cover: depth 32
cover: vcd_sim on

[engines]
smtbmc --nopresat bitwuzla

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_level_pool.sv ame_level_list_formal.sv ame_level_list_props.sv ame_level_list_bind.sv --top ame_level_list_formal -G NumHandles=8 -G NumLists=2
iceberg: read_slang -DFORMAL -DSYNTHESIS -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_level_pool.sv ame_level_list_formal.sv ame_level_list_props.sv ame_level_list_bind.sv --top ame_level_list_formal -G NumHandles=4 -G NumLists=1
cover: read_slang -DFORMAL -DSYNTHESIS -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_level_pool.sv ame_level_list_formal.sv ame_level_list_props.sv ame_level_list_bind.sv --top ame_level_list_formal -G NumHandles=4 -G NumLists=1
prep -top ame_level_list_formal
memory_map

[files]
../rtl/ame_assert.svh
../rtl/ame_pkg.sv
../rtl/ame_ram_sp.sv
../rtl/ame_init_counter.sv
../rtl/ame_fifo.sv
../rtl/ame_order_store.sv
../rtl/ame_level_pool.sv
ame_level_list_formal.sv
ame_level_list_props.sv
ame_level_list_bind.sv
