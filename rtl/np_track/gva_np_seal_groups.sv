// Sealed walker metadata groups

module gva_np_seal_groups
  import gva_read_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned GROUPS = 4,
    parameter int unsigned COUNT_W = 5,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam int unsigned ENTRY_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned GROUP_SLOT_W = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Walker entries
    input  logic [       DEPTH-1:0]                   entry_retire,
    input  logic [       DEPTH-1:0][     COUNT_W-1:0] group_first,
    output logic [       DEPTH-1:0]                   group_hit,
    output logic [       DEPTH-1:0][GROUP_SLOT_W-1:0] group_slot,
    // Free slot for the next metadata read
    output logic                                      slot_free_any,
    output logic [GROUP_SLOT_W-1:0]                   slot_free,
    // Metadata read issued into a free slot
    input  logic                                      open_valid,
    input  logic [GROUP_SLOT_W-1:0]                   open_slot,
    input  logic [     ENTRY_W-1:0]                   open_entry,
    input  logic [     COUNT_W-1:0]                   open_first,
    input  logic [     INDEX_W-1:0]                   open_tag,
    // Last record of a group started
    input  logic                                      close_valid,
    input  logic [GROUP_SLOT_W-1:0]                   close_slot,
    // Last metadata line written, and the slot of a line
    input  logic                                      meta_done,
    input  logic [     INDEX_W-1:0]                   line_tag,
    output logic [ META_SLOT_W-1:0]                   line_meta_slot
);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] tag_t;
  typedef logic [GROUP_SLOT_W-1:0] group_slot_t;

  logic   [GROUPS-1:0] slot_valid_q;
  logic   [GROUPS-1:0] slot_arrived_q;
  entry_t              slot_entry_q   [GROUPS];
  count_t              slot_first_q   [GROUPS];
  tag_t                slot_tag_q     [GROUPS];

  // Free metadata slot
  always_comb begin
    slot_free_any = 1'b0;
    slot_free     = '0;
    for (int s = GROUPS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        slot_free_any = 1'b1;
        slot_free     = group_slot_t'(s);
      end
    end
  end

  // Group of the next data read of each entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      group_hit[e]  = 1'b0;
      group_slot[e] = '0;
      for (int s = 0; s < GROUPS; s++) begin
        if (slot_valid_q[s] && slot_arrived_q[s] && (slot_entry_q[s] == entry_t'(e)) &&
            (slot_first_q[s] == group_first[e])) begin
          group_hit[e]  = 1'b1;
          group_slot[e] = group_slot_t'(s);
        end
      end
    end
  end

  // Metadata slot of a line, by its tag. The tag of a group is free again once the group has
  // arrived, so only groups still in flight are matched.
  always_comb begin
    line_meta_slot = '0;
    for (int s = 0; s < GROUPS; s++) begin
      if (slot_valid_q[s] && !slot_arrived_q[s] && (slot_tag_q[s] == line_tag)) begin
        line_meta_slot = META_SLOT_W'(s);
      end
    end
  end

  // Metadata slots: taken when the group is read, arrived with its last line, given back when
  // the last record of the group starts or the read ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_arrived_q <= '0;
      for (int s = 0; s < GROUPS; s++) begin
        slot_entry_q[s] <= '0;
        slot_first_q[s] <= '0;
        slot_tag_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < GROUPS; s++) begin
        if (entry_retire[slot_entry_q[s]]) begin
          slot_valid_q[s] <= 1'b0;
        end
        if (meta_done && (line_meta_slot == META_SLOT_W'(s))) begin
          slot_arrived_q[s] <= 1'b1;
        end
      end
      if (close_valid) begin
        slot_valid_q[close_slot] <= 1'b0;
      end
      if (open_valid) begin
        slot_valid_q[open_slot]   <= 1'b1;
        slot_arrived_q[open_slot] <= 1'b0;
        slot_entry_q[open_slot]   <= open_entry;
        slot_first_q[open_slot]   <= open_first;
        slot_tag_q[open_slot]     <= open_tag;
      end
    end
  end

endmodule
