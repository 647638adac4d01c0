// Park queues bound by CLEAR events

interface gob_clear_if;
  import gob_pkg::*;

  // No slot of the queue's book is in S4 to S14
  logic [PARK_QUEUES-1:0] quiet;

  // Release of the queue that the CLEAR in s[k].park_queue bound, one pulse
  logic [PARK_QUEUES-1:0] release_queue;

  modport hazard(output quiet, input release_queue);

  modport snap(input quiet, output release_queue);
endinterface
