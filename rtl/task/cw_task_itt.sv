// ITT hash table

module cw_task_itt
  import cw_pkg::*;
  import cw_task_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  hash_set_t        probe_set,
    input  sess_t            probe_session,
    input  logic      [31:0] probe_itt,
    output logic             probe_overflowed,
    output hash_loc_t        insert_loc,
    input  logic             insert,
    input  task_t            insert_task,
    input  logic             remove,
    input  hash_loc_t        remove_loc,
    input  task_t            remove_task,
    input  logic             lookup,
    input  logic             search,
    output logic             search_busy,
    output logic             search_ready,
    output logic             lookup_found,
    output task_t            lookup_task
);

  localparam int unsigned KeyWidth = SessWidth + 32;
  localparam int unsigned WordWidth = KeyWidth + TaskWidth;
  localparam int unsigned BankWidth = $clog2(TagBanks);
  localparam int unsigned TagWordWidth = $clog2(TagWords);

  typedef struct packed {
    sess_t       session;
    logic [31:0] itt;
    task_t       task_index;
  } hash_word_t;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [TagWordWidth-1:0] tag_word_t;

  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_WAYS,
    SEARCH_SCAN,
    SEARCH_READY
  } search_e;

  logic      [HashSets-1:0][HashWays-1:0] valid_q;
  // Tasks of each set that sit outside its ways, and the tasks that do
  task_t     [HashSets-1:0]               outside_count_q;
  logic      [TaskCount-1:0]              outside_q;
  hash_word_t                             way_data         [HashWays];
  hash_word_t                             write_word;
  logic      [HashWays-1:0]               probe_valid;
  logic      [HashWays-1:0]               read_valid_q;
  key_t                                   read_key_q;
  logic                                   way_hit;
  task_t                                  way_task;

  assign probe_valid = valid_q[probe_set];
  assign write_word = '{session: probe_session, itt: probe_itt, task_index: insert_task};

  // Pick the first free way, else keep the task outside the ways
  always_comb begin
    insert_loc = '{overflow: 1'b1, set: probe_set, way: 2'd0};
    for (int way = HashWays - 1; way >= 0; way--) begin
      if (!probe_valid[way]) begin
        insert_loc = '{overflow: 1'b0, set: probe_set, way: way[1:0]};
      end
    end
  end

  // Way RAMs hold the key and the task; valid bits stay in flops
  for (genvar way = 0; way < HashWays; way++) begin : g_way
    logic write_way;
    assign write_way = insert && !insert_loc.overflow && insert_loc.way == way[1:0];

    cw_sram_1p #(
        .Depth(HashSets),
        .Width(WordWidth)
    ) u_way (
        .clk       (clk),
        .enable    (write_way || lookup),
        .write     (write_way),
        .address   (probe_set),
        .write_data(write_word),
        .read_data (way_data[way])
    );
  end

  // A header and an engine event never execute in the same cycle, so an insert and a removal
  // never meet here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      outside_count_q <= '0;
      outside_q <= '0;
    end else begin
      if (insert) begin
        if (insert_loc.overflow) begin
          outside_count_q[probe_set] <= outside_count_q[probe_set] + 1'b1;
          outside_q[insert_task] <= 1'b1;
        end else begin
          valid_q[probe_set][insert_loc.way] <= 1'b1;
        end
      end
      if (remove) begin
        if (remove_loc.overflow) begin
          outside_count_q[remove_loc.set] <= outside_count_q[remove_loc.set] - 1'b1;
          outside_q[remove_task] <= 1'b0;
        end else begin
          valid_q[remove_loc.set][remove_loc.way] <= 1'b0;
        end
      end
    end
  end

  // Register the overflow of the head's set. A header executes at least a cycle after it
  // reaches the head, and only headers move tasks outside the ways, so the flag is never clear
  // while the set has such a task. A stale flag only costs a search.
  always_ff @(posedge clk) begin
    probe_overflowed <= outside_count_q[probe_set] != '0;
  end

  // Compare the ways when their words return
  always_ff @(posedge clk) begin
    if (lookup) begin
      read_valid_q <= probe_valid;
      read_key_q   <= {probe_session, probe_itt};
    end
  end

  always_comb begin
    way_hit  = 1'b0;
    way_task = '0;
    for (int unsigned way = 0; way < HashWays; way++) begin
      if (read_valid_q[way] && {way_data[way].session, way_data[way].itt} == read_key_q) begin
        way_hit  = 1'b1;
        way_task = way_data[way].task_index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag banks: the key of a task outside the ways, in the bank of its low index bits
  // ---------------------------------------------------------------------------
  search_e                    search_q;
  logic      [TagWords-1:0]   pending_q;
  logic                       scan_read;
  tag_word_t                  scan_word;
  logic                       compare_q;
  tag_word_t                  compare_word_q;
  key_t                       bank_data       [TagBanks];
  logic      [TagBanks-1:0]   bank_match;
  logic                       result_found_q;
  task_t                      result_task_q;
  logic                       search_hit_q;
  task_t                      search_task_q;
  logic      [TagWords-1:0]   word_outside;

  always_comb begin
    for (int unsigned word = 0; word < TagWords; word++) begin
      word_outside[word] = outside_q[word*TagBanks+:TagBanks] != '0;
    end
  end

  // Read the lowest word still to search
  always_comb begin
    scan_word = '0;
    for (int word = TagWords - 1; word >= 0; word--) begin
      if (pending_q[word]) begin
        scan_word = tag_word_t'(word);
      end
    end
  end
  assign scan_read = search_q == SEARCH_SCAN && pending_q != '0;

  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_bank
    logic write_bank;
    assign write_bank = insert && insert_loc.overflow &&
        insert_task[BankWidth-1:0] == bank[BankWidth-1:0];

    cw_sram_1p #(
        .Depth(TagWords),
        .Width(KeyWidth),
        .Macro(TagWords >= 32)
    ) u_tag (
        .clk       (clk),
        .enable    (write_bank || scan_read),
        .write     (write_bank),
        .address   (write_bank ? insert_task[TaskWidth-1:BankWidth] : scan_word),
        .write_data({probe_session, probe_itt}),
        .read_data (bank_data[bank])
    );

    // A task removed in this cycle no longer counts
    task_t compare_task;
    assign compare_task = {compare_word_q, bank[BankWidth-1:0]};
    assign bank_match[bank] = compare_q && outside_q[compare_task] &&
        !(remove && remove_loc.overflow && remove_task == compare_task) &&
        bank_data[bank] == read_key_q;
  end

  // Search the ways first, then every word that holds a task outside the ways, and hold the
  // result for the header until its lookup takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_q  <= SEARCH_IDLE;
      compare_q <= 1'b0;
    end else begin
      compare_q <= scan_read;
      unique case (search_q)
        SEARCH_IDLE: begin
          if (search) begin
            search_q <= SEARCH_WAYS;
          end
        end
        SEARCH_WAYS: begin
          search_q <= way_hit ? SEARCH_READY : SEARCH_SCAN;
        end
        SEARCH_SCAN: begin
          if (bank_match != '0 || pending_q == '0) begin
            search_q <= SEARCH_READY;
          end
        end
        default: begin
          if (lookup) begin
            search_q <= SEARCH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (search_q == SEARCH_WAYS) begin
      pending_q <= word_outside;
      result_found_q <= 1'b0;
    end else if (scan_read) begin
      pending_q[scan_word] <= 1'b0;
    end
    if (scan_read) begin
      compare_word_q <= scan_word;
    end
    for (int unsigned bank = 0; bank < TagBanks; bank++) begin
      if (search_q == SEARCH_SCAN && bank_match[bank]) begin
        result_found_q <= 1'b1;
        result_task_q  <= {compare_word_q, bank[BankWidth-1:0]};
      end
    end
    if (search_q == SEARCH_READY && remove && remove_loc.overflow &&
        remove_task == result_task_q) begin
      result_found_q <= 1'b0;
    end
  end

  assign search_busy  = search_q == SEARCH_WAYS || search_q == SEARCH_SCAN;
  assign search_ready = search_q == SEARCH_READY;

  // Hand the held result to the lookup that takes it
  always_ff @(posedge clk) begin
    if (lookup) begin
      search_hit_q  <= search_ready && result_found_q;
      search_task_q <= result_task_q;
    end
  end

  assign lookup_found = way_hit || search_hit_q;
  assign lookup_task  = way_hit ? way_task : search_task_q;

endmodule
