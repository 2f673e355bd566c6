// Reorder store

module pfh_reorder_store
  import pfh_pkg::*;
#(
    parameter int unsigned NUM_SRC      = 9,
    parameter int unsigned NUM_FEEDS    = 4,
    parameter int unsigned STORE_BLOCKS = 4096,
    parameter int unsigned STORE_BANKS  = 4
) (
    input logic            clk,
    input logic            rst_n,
    pfh_path_if.dst        wr         [NUM_SRC],
    pfh_store_ctl_if.store ctl        [NUM_FEEDS],
    pfh_drain_if.store     drain      [NUM_FEEDS],
    pfh_path_if.src        drain_data [NUM_FEEDS],
    pfh_status_if.store    status
);

endmodule
