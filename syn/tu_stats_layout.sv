// Statistics unit alone at the layout size.
module tu_stats_layout
  import tu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // EVENTS
    input logic        stat_valid_i,
    input stat_event_t stat_i,
    input logic        dequeue_valid_i,
    input dequeue_t    dequeue_i,

    // TABLES
    input  logic       table_req_valid_i,
    input  table_req_t table_req_i,
    output logic       table_rsp_valid_o,
    output table_rsp_t table_rsp_o
);

  tu_stats #(
      .Cfg(TuLayoutCfg)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done_o),
      .stat_valid_i     (stat_valid_i),
      .stat_i           (stat_i),
      .dequeue_valid_i  (dequeue_valid_i),
      .dequeue_i        (dequeue_i),
      .table_req_valid_i(table_req_valid_i),
      .table_req_i      (table_req_i),
      .table_rsp_valid_o(table_rsp_valid_o),
      .table_rsp_o      (table_rsp_o)
  );

endmodule
