# Level-list integrity under the rest, unlink and sweep engines, on the real order store and level
# pool with 8 handles, 2 level ids and one instrument. The reset task is a bounded proof from an
# empty book. The cover task starts from a preloaded book that the properties accept and shows
# that the harness reaches every unlink position, both refreshes and a whole instrument kill. A
# bounded proof from the preloaded book does not finish at a useful depth. The engine files are
# the read_slang line and the files section below.

[tasks]
reset
cover: preloaded

[options]
reset: mode bmc
reset: depth 21
cover: mode cover
cover: depth 16
vcd off

[engines]
smtbmc --nopresat bitwuzla

[script]
reset: read_slang -DFORMAL -DSYNTHESIS -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_level_pool.sv ame_match_chan.sv ame_match_free.sv ame_match_fok.sv ame_match_sweep_chase.sv ame_match_lookahead.sv ame_match_sweep_emit.sv ame_match_sweep_slice.sv ame_match_sweep_keep.sv ame_match_sweep_writeback.sv ame_match_sweep_passive.sv ame_match_sweep_fill.sv ame_match_sweep.sv ame_match_track.sv ame_match_bulk_source.sv ame_match_bulk_log.sv ame_match_bulk_cancel.sv ame_match_bulk.sv ame_match_unlink_single.sv ame_match_unlink.sv ame_match_rest.sv ame_book_list_formal.sv ame_book_list_props.sv --top ame_book_list_formal -G NumHandles=8 -G NumIds=2
preloaded: read_slang -DFORMAL -DSYNTHESIS -I. ame_pkg.sv ame_ram_sp.sv ame_init_counter.sv ame_fifo.sv ame_order_store.sv ame_level_pool.sv ame_match_chan.sv ame_match_free.sv ame_match_fok.sv ame_match_sweep_chase.sv ame_match_lookahead.sv ame_match_sweep_emit.sv ame_match_sweep_slice.sv ame_match_sweep_keep.sv ame_match_sweep_writeback.sv ame_match_sweep_passive.sv ame_match_sweep_fill.sv ame_match_sweep.sv ame_match_track.sv ame_match_bulk_source.sv ame_match_bulk_log.sv ame_match_bulk_cancel.sv ame_match_bulk.sv ame_match_unlink_single.sv ame_match_unlink.sv ame_match_rest.sv ame_book_list_formal.sv ame_book_list_props.sv --top ame_book_list_formal -G NumHandles=8 -G NumIds=2 -G Preload=1 -G MaxOps=1
prep -top ame_book_list_formal
memory_map

[files]
../rtl/ame_assert.svh
../rtl/ame_pkg.sv
../rtl/ame_ram_sp.sv
../rtl/ame_init_counter.sv
../rtl/ame_fifo.sv
../rtl/ame_order_store.sv
../rtl/ame_level_pool.sv
../rtl/ame_match_chan.sv
../rtl/ame_match_free.sv
../rtl/ame_match_fok.sv
../rtl/ame_match_sweep_chase.sv
../rtl/ame_match_lookahead.sv
../rtl/ame_match_sweep_emit.sv
../rtl/ame_match_sweep_slice.sv
../rtl/ame_match_sweep_keep.sv
../rtl/ame_match_sweep_writeback.sv
../rtl/ame_match_sweep_passive.sv
../rtl/ame_match_sweep_fill.sv
../rtl/ame_match_sweep.sv
../rtl/ame_match_track.sv
../rtl/ame_match_bulk_source.sv
../rtl/ame_match_bulk_log.sv
../rtl/ame_match_bulk_cancel.sv
../rtl/ame_match_bulk.sv
../rtl/ame_match_unlink_single.sv
../rtl/ame_match_unlink.sv
../rtl/ame_match_rest.sv
ame_book_list_formal.sv
ame_book_list_props.sv
