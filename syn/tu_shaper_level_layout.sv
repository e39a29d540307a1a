// One level of the shaper engine alone at the layout size.
module tu_shaper_level_layout
  import tu_pkg::*;
#(
    // The flow gives the level as a number, because Verilator takes no enumeration
    // name on its command line.
    parameter int unsigned LevelNumber = LevelSubscriber,
    localparam level_e Level = level_e'(LevelNumber),
    localparam int unsigned Entries = Level == LevelSubscriber ? TuLayoutCfg.NumSubscribers
        : Level == LevelGroup ? TuLayoutCfg.NumGroups : TuLayoutCfg.NumPorts,
    localparam bit HasWheel = Level != LevelPort,
    localparam int unsigned NodeWidth = width_of(Entries),
    localparam int unsigned FlagEntries = HasWheel ? 1 : Entries
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic phase_i,
    output logic init_done_o,

    input logic [ShaperTimeWidth-1:0] now_i,
    input overhead_t overhead_i,

    // DECISIONS
    input logic dec_valid_i,
    input logic [NodeWidth-1:0] dec_node_i,
    input logic check_valid_i,
    input length_t check_length_i,
    output logic ok_o,
    output logic hold_o,
    input logic squash_i,
    input logic commit_valid_i,
    input logic [NodeWidth-1:0] commit_node_i,
    output logic spend_valid_o,
    output logic spend_pir_o,
    output logic spend_cir_o,
    output bound_t spend_bound_o,

    // TABLE
    input logic batch_i,
    input logic table_valid_i,
    input logic table_write_i,
    input logic [NodeWidth-1:0] table_node_i,
    input shaper_config_t table_config_i,
    output logic table_done_o,
    output shaper_entry_t table_entry_o,

    // EVENTS AND LEVELS
    output logic event_valid_o,
    input logic event_ready_i,
    output shaper_event_t event_o,
    output logic [FlagEntries-1:0] pir_ok_o,
    output logic [FlagEntries-1:0] cir_ok_o
);

  tu_shaper_level #(
      .Entries(Entries),
      .HasWheel(HasWheel),
      .Level(Level),
      .WheelSlots(TuLayoutCfg.ShaperWheelSlots),
      .ShortEntries(TuLayoutCfg.ShaperShortEntries),
      .EventDepth(TuLayoutCfg.ShaperEventDepth)
  ) u_level (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .phase_i(phase_i),
      .init_done_o(init_done_o),
      .now_i(now_i),
      .overhead_i(overhead_i),
      .dec_valid_i(dec_valid_i),
      .dec_node_i(dec_node_i),
      .check_valid_i(check_valid_i),
      .check_length_i(check_length_i),
      .ok_o(ok_o),
      .hold_o(hold_o),
      .squash_i(squash_i),
      .commit_valid_i(commit_valid_i),
      .commit_node_i(commit_node_i),
      .spend_valid_o(spend_valid_o),
      .spend_pir_o(spend_pir_o),
      .spend_cir_o(spend_cir_o),
      .spend_bound_o(spend_bound_o),
      .batch_i(batch_i),
      .table_valid_i(table_valid_i),
      .table_write_i(table_write_i),
      .table_node_i(table_node_i),
      .table_config_i(table_config_i),
      .table_done_o(table_done_o),
      .table_entry_o(table_entry_o),
      .event_valid_o(event_valid_o),
      .event_ready_i(event_ready_i),
      .event_o(event_o),
      .pir_ok_o(pir_ok_o),
      .cir_ok_o(cir_ok_o)
  );

endmodule
