// Pulse gate of bg_null. Each slot keeps at most two predicted pulse intervals, an older and a
// newer one, in flops; a third arrival merges the two into one (older first, later last, larger
// power level) and waits as the newer entry, so nothing is ever dropped. An arrival that starts
// before the slot's newest entry (after a restart) is joined with every waiting entry of the
// slot instead. While a sample scans, every cycle removes the older entry of the lowest-numbered
// slot whose entry starts at or before the sample's last input sample, and a strong one moves
// the exclusion end E two cycles later. The scan is over when no slot has such an entry and E
// is up to date, and the sample is excluded when it starts at or before E.
module bg_null_gate
  import bg_pkg::*;
  import bg_null_pkg::*;
#(
    parameter type gate_t = bg_pkg::bg_gate_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  gate_t                gate_i,
    input  logic                 gate_valid_i,
    input  logic                 scan_i,
    input  logic  [BG_IDX_W-1:0] lo_i,
    input  logic  [BG_IDX_W-1:0] hi_i,
    input  logic                 gate_en_i,
    input  logic  [        15:0] thresh_i,
    input  logic  [        11:0] tail_i,
    output logic                 scan_done_o,
    output logic                 exclude_o
);

  localparam int unsigned Slots = BG_SLOTS;
  localparam int unsigned SlotW = BG_SLOT_W;

  // Arriving interval, its power kept as a level
  null_gate_entry_t             arrival;
  logic             [SlotW-1:0] arrival_slot;

  assign arrival_slot  = gate_i.slot;
  assign arrival.first = gate_i.first;
  assign arrival.last  = gate_i.last;
  assign arrival.level = null_gate_level(gate_i.power);

  // Entries per slot; an entry written during a scan is fresh and waits for the next sample
  null_gate_entry_t             older_q          [Slots];
  null_gate_entry_t             newer_q          [Slots];
  logic             [Slots-1:0] older_valid_q;
  logic             [Slots-1:0] newer_valid_q;
  logic             [Slots-1:0] older_fresh_q;
  logic             [Slots-1:0] newer_fresh_q;

  // Merge of the arriving slot's two entries
  null_gate_entry_t             merge_older;
  null_gate_entry_t             merge_newer;
  logic                         newer_here;
  logic                         newer_ends_first;
  null_gate_entry_t             merged;

  assign merge_older = older_q[arrival_slot];
  assign merge_newer = newer_q[arrival_slot];
  assign newer_here = newer_valid_q[arrival_slot];
  assign newer_ends_first = idx_le(merge_newer.last, merge_older.last);
  assign merged.first = merge_older.first;
  assign merged.last = newer_ends_first ? merge_older.last : merge_newer.last;
  assign merged.level     = (merge_newer.level > merge_older.level) ? merge_newer.level :
                                                                      merge_older.level;

  // Out-of-order arrival, joined with every waiting entry of its slot. The older entry is left
  // out of the join when this scan removes it in the same cycle.
  logic                              out_of_order;
  logic                              arrival_ends_older;
  logic                              arrival_ends_newer;
  null_gate_entry_t                  joined_all;
  null_gate_entry_t                  joined_newer;
  logic             [NullLevelW-1:0] level_all;

  assign out_of_order = !idx_le(newer_here ? merge_newer.first : merge_older.first, arrival.first);
  assign arrival_ends_older = idx_le(arrival.last, merge_older.last);
  assign arrival_ends_newer = idx_le(arrival.last, merge_newer.last);
  assign level_all = newer_here ? merged.level : merge_older.level;

  always_comb begin
    joined_all.first = idx_le(arrival.first, merge_older.first) ? arrival.first : merge_older.first;
    if (newer_here && !newer_ends_first) begin
      joined_all.last = arrival_ends_newer ? merge_newer.last : arrival.last;
    end else begin
      joined_all.last = arrival_ends_older ? merge_older.last : arrival.last;
    end
    joined_all.level   = (arrival.level > level_all) ? arrival.level : level_all;

    joined_newer.first = arrival.first;
    joined_newer.last  = arrival_ends_newer ? merge_newer.last : arrival.last;
    joined_newer.level = (arrival.level > merge_newer.level) ? arrival.level : merge_newer.level;
  end

  // Removal: the lowest slot whose older entry is due
  logic [Slots-1:0] due;
  logic [Slots-1:0] pop;
  logic             any_due;
  logic [SlotW-1:0] pick;

  for (genvar s = 0; s < Slots; s++) begin : g_due
    assign due[s] = older_valid_q[s] && !older_fresh_q[s] && idx_le(older_q[s].first, hi_i);
  end

  assign any_due = |due;
  assign pop     = scan_i ? (due & (~due + 1'b1)) : '0;

  always_comb begin
    pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (due[s]) pick = SlotW'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_valid_q <= '0;
      newer_valid_q <= '0;
      older_fresh_q <= '0;
      newer_fresh_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (gate_valid_i && arrival_slot == SlotW'(s)) begin
          if (!older_valid_q[s] || (pop[s] && !newer_valid_q[s])) begin
            older_valid_q[s] <= 1'b1;
            older_fresh_q[s] <= scan_i;
          end else begin
            if (pop[s]) older_fresh_q[s] <= newer_fresh_q[s];
            newer_valid_q[s] <= !out_of_order;
            newer_fresh_q[s] <= scan_i;
          end
        end else if (pop[s]) begin
          older_valid_q[s] <= newer_valid_q[s];
          older_fresh_q[s] <= newer_fresh_q[s];
          newer_valid_q[s] <= 1'b0;
        end
        if (!scan_i) begin
          older_fresh_q[s] <= 1'b0;
          newer_fresh_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Slots; s++) begin
      if (gate_valid_i && arrival_slot == SlotW'(s)) begin
        if (!older_valid_q[s] || (pop[s] && !newer_valid_q[s])) begin
          older_q[s] <= arrival;
        end else if (out_of_order) begin
          older_q[s] <= pop[s] ? joined_newer : joined_all;
        end else begin
          if (pop[s]) older_q[s] <= newer_q[s];
          else if (newer_valid_q[s]) older_q[s] <= merged;
          newer_q[s] <= arrival;
        end
      end else if (pop[s]) begin
        older_q[s] <= newer_q[s];
      end
    end
  end

  // Strength and reach of the removed entry
  logic                  picked_q;
  logic [  BG_IDX_W-1:0] picked_last_q;
  logic [NullLevelW-1:0] picked_level_q;
  logic                  reach_valid_q;
  logic                  heavy_q;
  logic [  BG_IDX_W-1:0] reach_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q      <= 1'b0;
      reach_valid_q <= 1'b0;
    end else begin
      picked_q      <= scan_i && any_due;
      reach_valid_q <= picked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    picked_last_q  <= older_q[pick].last;
    picked_level_q <= older_q[pick].level;
    heavy_q        <= gate_en_i && picked_level_q > NullLevelW'(thresh_i);
    reach_q        <= picked_last_q + BG_IDX_W'(tail_i);
  end

  // Exclusion end
  logic                seen_q;
  logic [BG_IDX_W-1:0] end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      end_q  <= '0;
    end else if (reach_valid_q && heavy_q && (!seen_q || idx_lt(end_q, reach_q))) begin
      seen_q <= 1'b1;
      end_q  <= reach_q;
    end
  end

  assign scan_done_o = scan_i && !any_due && !picked_q && !reach_valid_q;
  assign exclude_o   = seen_q && idx_le(lo_i, end_q);

`ifndef SYNTHESIS
  a_newer_behind_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (newer_valid_q & ~older_valid_q) == '0)
  else $error("bg_null_gate: newer entry without an older one");
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !gate_valid_i)
  else $error("bg_null_gate: interval while reset is asserted");
`endif

endmodule
