// Tracker to gap controller
// TEAM RULES, READ BEFORE WRITING THIS FILE: /work/build/common_designer.txt binds you
// (setting, house rules, style, registries, standards, deadline 09:50 UTC, report). Never commit.
// Delete these three lines when you write the body.

interface pfh_gap_if;
  import pfh_pkg::*;

  logic req_valid;
  logic req_ready;
  logic resp_valid;

  modport tracker(output req_valid, input req_ready, input resp_valid);

  modport gap(input req_valid, output req_ready, output resp_valid);
endinterface
