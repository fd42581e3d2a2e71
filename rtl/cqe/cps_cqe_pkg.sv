// Completion unit: intake entries and the write items of the CQ stage
package cps_cqe_pkg;

  import cps_pkg::*;

  // A completion request, or an event of a QP that goes to its CQ's event queue.
  // An event keeps its QPN in req.qpn and the CQ in req.cqn. An event without a
  // CQ (an SRQ, a context or a ring entry) goes to event queue 0 unlocked.
  typedef struct packed {
    logic is_event;
    logic no_cq;
    event_type_e event_type;
    qp_err_e cause;
    cqe_req_t req;
  } cqe_entry_t;

  // A CQE write, an event, or a CQE with the event it raised
  typedef struct packed {
    logic cqe_valid;
    logic event_valid;
    event_type_e event_type;
    qp_err_e cause;
    logic [QpnW-1:0] number;
    logic [EqnW-1:0] eqn;
    logic [HostAddrW-1:0] cqe_addr;
    cqe_t cqe;
  } cqe_item_t;

endpackage
