// Backlog of one feed scheduler

interface pfh_backlog_if;
  logic pending;

  modport sched(output pending);
endinterface
