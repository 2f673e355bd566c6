# Reorder store with two sources, two feeds and 4 blocks, bounded at depth 16.
# A freed block is first taken again as a first block at step 14 and as a later block at step 15.
# No reused block is freed again within 20 steps.
# The trackers append each packet to the tail of their list and drain from its head, and take a
# block only while the promised blocks and the offered first blocks fit in the store.
# Left out: insertion in the middle of a list, packets of more than two blocks, reset under
# traffic, the payload data and the emitted beats.

[options]
mode bmc
depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top pfh_store_links_formal pfh_pkg.sv pfh_path_if.sv pfh_store_ctl_if.sv pfh_drain_if.sv pfh_status_if.sv pfh_fifo.sv pfh_rr_arb.sv pfh_ram_1r1w.sv pfh_ram_1p.sv pfh_store_writer.sv pfh_store_reader.sv pfh_store_banks.sv pfh_store_links.sv pfh_store_free_list.sv pfh_reorder_store.sv pfh_store_links_formal.sv
prep -top pfh_store_links_formal
# Map the RAMs and queues to flops and split them, so the payload bits that no property reads are dropped
flatten
memory_map
opt -full
splitcells
opt_clean -purge

[files]
rtl/pkg/pfh_pkg.sv
rtl/if/pfh_path_if.sv
rtl/if/pfh_store_ctl_if.sv
rtl/if/pfh_drain_if.sv
rtl/if/pfh_status_if.sv
rtl/common/pfh_fifo.sv
rtl/common/pfh_rr_arb.sv
rtl/common/pfh_ram_1r1w.sv
rtl/common/pfh_ram_1p.sv
rtl/store/pfh_store_writer.sv
rtl/store/pfh_store_reader.sv
rtl/store/pfh_store_banks.sv
rtl/store/pfh_store_links.sv
rtl/store/pfh_store_free_list.sv
rtl/store/pfh_reorder_store.sv
dv/formal/pfh_store_links_formal.sv
