# Line FIFO of 4 payload words and 4 packet slots, with 2 feeds.
# The order task is bounded at depth 9. Both wraps of the FIFO (payload RAM and packet slots) are
# reached by step 6. The space task proves the handshake and space properties by k-induction.
# The payload banks give free read data in every cycle that does not follow a read, as the macros do.
# Left out: reset under traffic, the verdict descriptor fields, which only pass through,
# and the full-size FIFO, whose counters are wider but whose logic is the same.

[tasks]
order
space

[options]
order: mode bmc
order: depth 9
space: mode prove
space: depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal pfh_free_bit.v
order: read_slang --top pfh_line_fifo_formal pfh_pkg.sv pfh_ingress_if.sv pfh_verdict_if.sv pfh_verdict_room_if.sv pfh_feedpath_if.sv pfh_read_port_if.sv pfh_path_if.sv pfh_fifo.sv pfh_ram_1r1w_macro.sv pfh_line_fifo.sv pfh_line_fifo_formal.sv
space: read_slang -G INVARIANTS=1 --top pfh_line_fifo_formal pfh_pkg.sv pfh_ingress_if.sv pfh_verdict_if.sv pfh_verdict_room_if.sv pfh_feedpath_if.sv pfh_read_port_if.sv pfh_path_if.sv pfh_fifo.sv pfh_ram_1r1w_macro.sv pfh_line_fifo.sv pfh_line_fifo_formal.sv
prep -top pfh_line_fifo_formal
# Map the queues to flops and split them, so the verdict fields that no property reads are dropped
flatten
memory_map
opt -full
splitcells
opt_clean -purge
# Keep only the handshake and space properties with their invariants, which induction closes
space: chformal -assert -remove pfh_line_fifo_formal/a_word_* pfh_line_fifo_formal/a_read_* pfh_line_fifo_formal/a_one_port %u %u
space: chformal -cover -remove

[files]
rtl/pkg/pfh_pkg.sv
rtl/if/pfh_ingress_if.sv
rtl/if/pfh_verdict_if.sv
rtl/if/pfh_verdict_room_if.sv
rtl/if/pfh_feedpath_if.sv
rtl/if/pfh_read_port_if.sv
rtl/if/pfh_path_if.sv
rtl/common/pfh_fifo.sv
dv/formal/pfh_ram_1r1w_macro.sv
rtl/ingress/pfh_line_fifo.sv
dv/formal/pfh_free_bit.v
dv/formal/pfh_line_fifo_formal.sv
