// ITT table

module cw_task_itt
  import cw_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  sess_t        probe_session,
    input  logic  [31:0] probe_itt,
    input  logic         insert,
    input  task_t        insert_task,
    input  logic         remove,
    input  task_t        remove_task,
    input  logic         lookup,
    output logic         lookup_found,
    output task_t        lookup_task
);

  localparam int unsigned KeyWidth = SessWidth + 32;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = TaskCount / GroupSize;
  localparam int unsigned MemberWidth = $clog2(GroupSize);
  localparam int unsigned GroupWidth = $clog2(Groups);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [MemberWidth-1:0] member_t;
  typedef logic [GroupWidth-1:0] group_t;

  // The store is compared whole on every lookup and never read by address, so it stays in flops
  key_t    [TaskCount-1:0] key_q;
  logic    [TaskCount-1:0] valid_q;
  key_t                    probe_key;

  assign probe_key = {probe_session, probe_itt};

  // Enter the key under the task's own index, and drop it when the task is freed. A header and an
  // engine event never execute in the same cycle, so an insert and a removal never meet here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (insert) begin
        valid_q[insert_task] <= 1'b1;
      end
      if (remove) begin
        valid_q[remove_task] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      key_q[insert_task] <= probe_key;
    end
  end

  // Compare every entry, and register the hit and lowest matching member of each group
  logic    [Groups-1:0] group_hit;
  member_t [Groups-1:0] group_member;
  logic    [Groups-1:0] group_hit_q;
  member_t [Groups-1:0] group_member_q;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    logic [GroupSize-1:0] match;

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      assign match[member] = valid_q[group*GroupSize+member] &&
          key_q[group*GroupSize+member] == probe_key;
    end

    always_comb begin
      group_member[group] = '0;
      for (int position = GroupSize - 1; position >= 0; position--) begin
        if (match[position]) begin
          group_member[group] = member_t'(position);
        end
      end
    end
    assign group_hit[group] = match != '0;
  end

  always_ff @(posedge clk) begin
    if (lookup) begin
      group_hit_q    <= group_hit;
      group_member_q <= group_member;
    end
  end

  // Name the lowest group that hit in the cycle after the compare
  group_t hit_group;

  always_comb begin
    hit_group = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (group_hit_q[group]) begin
        hit_group = group_t'(group);
      end
    end
  end

  assign lookup_found = group_hit_q != '0;
  assign lookup_task  = {hit_group, group_member_q[hit_group]};

endmodule
