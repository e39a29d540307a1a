// Flag update and list links of an insertion at one scheduling level.
module tu_node_link
  import tu_pkg::*;
  import tu_node_pkg::*;
#(
    parameter bit SharedBulk = 1'b1  // committed and excess listings exclude each other
) (
    input  logic           commit_i,
    input  flags_t         flags_i,
    input  deficit_t       deficit_i,
    input  deficit_t       quantum_i,
    input  logic     [2:0] set_listed_i,
    input  logic           set_bulk_i,
    input  logic           to_excess_i,
    input  logic           to_committed_i,
    input  logic           wheel_set_i,
    input  logic           wheel_clear_i,
    input  logic           bound_we_i,
    input  bound_t         bound_i,
    input  logic           strict_we_i,
    input  logic           strict_i,
    output logic     [2:0] link_o,           // tiers the child is linked into
    output logic     [2:0] front_o,          // of those, pushed at the head
    output logic           deficit_write_o,
    output deficit_t       deficit_o,
    output flags_t         flags_o,
    output logic     [2:0] became_live_o
);

  logic [2:0] listed;
  logic [2:0] serving;
  logic [2:0] serving_old;
  logic excess;
  logic wheel;
  logic [2:0] live_old;
  logic [2:0] live_new;
  logic resume;

  always_comb begin
    logic bulk;
    excess = to_excess_i ? 1'b1 : to_committed_i ? 1'b0 : flags_i.excess;
    wheel  = wheel_set_i ? 1'b1 : wheel_clear_i ? 1'b0 : flags_i.wheel;
    listed = flags_i.listed | set_listed_i;
    if (SharedBulk) begin
      bulk = listed[TierCommitted] || listed[TierExcess] || set_bulk_i;
      listed[TierCommitted] = bulk && !excess;
      listed[TierExcess] = bulk && excess;
    end
    serving = serving_tiers(listed, excess, SharedBulk);
    serving_old = serving_tiers(flags_i.listed, flags_i.excess, SharedBulk);
    for (int t = 0; t < 3; t++) begin
      live_old[t] = flags_i.entry[t] && serving_old[t] && !flags_i.wheel;
      link_o[t]   = commit_i && serving[t] && !wheel && !flags_i.entry[t];
      live_new[t] = (flags_i.entry[t] || link_o[t]) && serving[t] && !wheel;
    end

    // A wheel return or a tier move in the middle of a DRR turn resumes the turn at the
    // head of its bulk list. Strict lists stay round robin by packet.
    resume = wheel_clear_i || to_excess_i || to_committed_i;
    front_o = '0;
    front_o[TierCommitted] = resume && deficit_i > 0;
    front_o[TierExcess] = resume && deficit_i > 0;
    front_o = front_o & link_o;

    deficit_o = deficit_i;
    deficit_write_o = (link_o[TierCommitted] || link_o[TierExcess]) && deficit_i <= 0;
    if (deficit_write_o) begin
      deficit_o = deficit_i + quantum_i;
    end

    flags_o = flags_i;
    flags_o.entry = flags_i.entry | link_o;
    flags_o.listed = listed;
    flags_o.excess = excess;
    flags_o.wheel = wheel;
    flags_o.bound = bound_we_i ? bound_floor(bound_i) : flags_i.bound;
    if (deficit_write_o) begin
      flags_o.positive = deficit_o > 0;
    end
    if (strict_we_i) begin
      flags_o.strict = strict_i;
    end
  end

  assign became_live_o = commit_i ? live_new & ~live_old : '0;

endmodule
