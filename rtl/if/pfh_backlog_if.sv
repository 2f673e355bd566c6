// Backlog of one feed scheduler

interface pfh_backlog_if;
  logic pending;
  logic busy;

  modport sched(output pending, output busy);
endinterface
