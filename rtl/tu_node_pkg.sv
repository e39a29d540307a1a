// Decision types shared by the node scheduler's modules.
package tu_node_pkg;
  import tu_pkg::*;

  typedef enum logic [2:0] {
    ActServe       = 3'd0,
    ActSubRotate   = 3'd1,
    ActSubPop      = 3'd2,
    ActGroupRotate = 3'd3,
    ActGroupPop    = 3'd4
  } action_e;

  typedef struct packed {
    port_t       port;
    tier_e       port_tier;    // list of the port the group was taken from
    tier_e       tier;         // list of the group the subscriber is taken from
    group_t      group;
    subscriber_t subscriber;
    action_e     action;
    logic        node_strict;
  } pick_t;

  // Decisions past S2, oldest last
  localparam int unsigned FlightS3 = 0;
  localparam int unsigned FlightS4 = 1;
  localparam int unsigned FlightS5 = 2;
  localparam int unsigned FlightS6 = 3;
  localparam int unsigned FlightApply = 4;
  localparam int unsigned FlightStages = 5;

endpackage
