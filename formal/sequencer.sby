[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top ame_sequencer_formal ame_pkg.sv ame_fifo.sv ame_seq_tick.sv ame_seq_event_queue.sv ame_sequencer.sv ame_sequencer_formal.sv
prep -top ame_sequencer_formal

[files]
../rtl/ame_assert.svh
../rtl/ame_pkg.sv
../rtl/ame_fifo.sv
../rtl/ame_seq_tick.sv
../rtl/ame_seq_event_queue.sv
../rtl/ame_sequencer.sv
ame_sequencer_formal.sv
