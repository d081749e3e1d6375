module pfd_ilv_build (
    clk,
    rst_n,
    start,
    start_bank,
    start_kind,
    start_dir,
    start_commit,
    cancel,
    active,
    bank,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata,
    ram_perr,
    done,
    done_ok,
    done_commit,
    done_dir,
    done_bank
);

  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer POSITIONS = 2048;
  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer WORD_W = SLOTS * POS_W;
  localparam integer ADDR_W = 8;
  localparam integer TABLE_ADDR_W = 7;
  localparam integer TABLE_WORDS = 128;
  localparam [ADDR_W-1:0] BIT_WORDS = 8'd128;
  localparam [ADDR_W-1:0] SYMBOL_WORDS = 8'd64;
  localparam [POS_W-1:0] LAST_BIT = 11'd2047;
  localparam [POS_W-1:0] LAST_SYMBOL = 11'd1023;

  // directions: 0 builds the inverse from T, 1 builds T from the inverse
  localparam DIR_INVERSE = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [BANK_W-1:0] start_bank;
  input wire start_kind;
  input wire start_dir;
  input wire start_commit;
  input wire cancel;
  output wire active;
  output wire [BANK_W-1:0] bank;
  output wire ram_en;
  output wire ram_we;
  output wire [ADDR_W-1:0] ram_addr;
  output wire [WORD_W-1:0] ram_wdata;
  input wire [WORD_W-1:0] ram_rdata;
  input wire ram_perr;
  output wire done;
  output wire done_ok;
  output wire done_commit;
  output wire done_dir;
  output wire [BANK_W-1:0] done_bank;

  reg run_q;
  reg read_phase_q;
  reg [BANK_W-1:0] bank_q;
  reg kind_q;
  reg dir_q;
  reg commit_q;

  // source walk, two words ahead
  reg [TABLE_ADDR_W-1:0] source_addr_q;
  reg [ADDR_W-1:0] source_left_q;
  reg [WORD_W-1:0] source_head_q;
  reg [WORD_W-1:0] source_next_q;
  reg [1:0] source_count_q;
  reg source_pending_q;
  reg [POS_W-1:0] pick_index_q;
  reg picked_last_q;

  // picked entry, waiting for a read cycle
  reg pick_valid_q;
  reg [POS_W-1:0] pick_entry_q;
  reg [POS_W-1:0] pick_value_q;
  reg pick_last_q;

  // destination words touched in this build, and the previous entry's word
  reg [TABLE_WORDS-1:0] touched_q;
  reg previous_valid_q;
  reg [TABLE_ADDR_W-1:0] previous_word_q;

  // entry pipeline: macro read, read data, merge
  reg e1_live_q;
  reg e1_write_q;
  reg e1_read_q;
  reg e1_same_q;
  reg e1_last_q;
  reg [POS_W-1:0] e1_entry_q;
  reg [SLOT_W-1:0] e1_slot_q;
  reg [TABLE_ADDR_W-1:0] e1_word_q;
  reg e2_live_q;
  reg e2_write_q;
  reg e2_read_q;
  reg e2_same_q;
  reg e2_last_q;
  reg [POS_W-1:0] e2_entry_q;
  reg [SLOT_W-1:0] e2_slot_q;
  reg [TABLE_ADDR_W-1:0] e2_word_q;
  reg e3_live_q;
  reg e3_write_q;
  reg e3_read_q;
  reg e3_same_q;
  reg e3_last_q;
  reg [POS_W-1:0] e3_entry_q;
  reg [SLOT_W-1:0] e3_slot_q;
  reg [TABLE_ADDR_W-1:0] e3_word_q;
  reg [WORD_W-1:0] e3_rdata_q;
  reg source_read1_q;
  reg source_read2_q;
  reg [WORD_W-1:0] last_word_q;

  // port request, one read or write per cycle
  reg req_en_q;
  reg req_we_q;
  reg [ADDR_W-1:0] req_addr_q;

  reg fail_q;
  reg [POSITIONS-1:0] hit_q;
  reg done_q;
  reg done_ok_q;

  wire [POS_W-1:0] last_index = kind_q ? LAST_SYMBOL : LAST_BIT;

  // read cycle: the next source word first, else the picked entry
  wire source_want = source_left_q != {ADDR_W{1'b0}}
      && {1'b0, source_count_q} + {2'd0, source_pending_q} < 3'd2;
  wire source_read = run_q && read_phase_q && source_want;
  wire entry_issue = run_q && read_phase_q && !source_want && pick_valid_q;

  // The previous entry's write lands after this entry's read would, so an entry
  // in the same word takes the last merged word instead of reading. The first
  // entry in a word merges into zeros, so a build never reads unwritten words.
  wire [TABLE_ADDR_W-1:0] pick_word = pick_value_q[POS_W-1:SLOT_W];
  wire pick_in_range = !kind_q || !pick_value_q[POS_W-1];
  wire pick_first = !touched_q[pick_word];
  wire pick_same = previous_valid_q && previous_word_q == pick_word;
  wire pick_read = pick_in_range && !pick_first && !pick_same;

  // write cycle: pick the next entry from the source head word
  wire source_pop_ready = source_count_q != 2'd0;
  wire [SLOT_W-1:0] pick_slot = pick_index_q[SLOT_W-1:0];
  wire pick = run_q && !read_phase_q && !pick_valid_q && !picked_last_q && source_pop_ready;
  wire source_pop = pick && pick_slot == {SLOT_W{1'b1}};
  wire [1:0] source_kept = source_count_q - {1'b0, source_pop};

  // merge of the entry whose read data came back last cycle
  reg [WORD_W-1:0] merge_base;
  reg [WORD_W-1:0] merged;
  always @* begin
    if (e3_same_q) begin
      merge_base = last_word_q;
    end else if (e3_read_q) begin
      merge_base = e3_rdata_q;
    end else begin
      merge_base = {WORD_W{1'b0}};
    end
    merged = merge_base;
    merged[e3_slot_q*POS_W+:POS_W] = e3_entry_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q            <= 1'b0;
      read_phase_q     <= 1'b0;
      bank_q           <= {BANK_W{1'b0}};
      kind_q           <= 1'b0;
      dir_q            <= DIR_INVERSE;
      commit_q         <= 1'b0;
      source_addr_q    <= {TABLE_ADDR_W{1'b0}};
      source_left_q    <= {ADDR_W{1'b0}};
      source_count_q   <= 2'd0;
      source_pending_q <= 1'b0;
      pick_index_q     <= {POS_W{1'b0}};
      picked_last_q    <= 1'b0;
      pick_valid_q     <= 1'b0;
      touched_q        <= {TABLE_WORDS{1'b0}};
      previous_valid_q <= 1'b0;
      previous_word_q  <= {TABLE_ADDR_W{1'b0}};
      e1_live_q        <= 1'b0;
      e1_write_q       <= 1'b0;
      e1_read_q        <= 1'b0;
      e2_live_q        <= 1'b0;
      e2_write_q       <= 1'b0;
      e2_read_q        <= 1'b0;
      e3_live_q        <= 1'b0;
      e3_write_q       <= 1'b0;
      e3_read_q        <= 1'b0;
      source_read1_q   <= 1'b0;
      source_read2_q   <= 1'b0;
      req_en_q         <= 1'b0;
      req_we_q         <= 1'b0;
      req_addr_q       <= {ADDR_W{1'b0}};
      fail_q           <= 1'b0;
      hit_q            <= {POSITIONS{1'b0}};
      done_q           <= 1'b0;
      done_ok_q        <= 1'b0;
    end else if (cancel) begin
      run_q            <= 1'b0;
      source_left_q    <= {ADDR_W{1'b0}};
      source_count_q   <= 2'd0;
      source_pending_q <= 1'b0;
      pick_valid_q     <= 1'b0;
      e1_live_q        <= 1'b0;
      e1_write_q       <= 1'b0;
      e1_read_q        <= 1'b0;
      e2_live_q        <= 1'b0;
      e2_write_q       <= 1'b0;
      e2_read_q        <= 1'b0;
      e3_live_q        <= 1'b0;
      e3_write_q       <= 1'b0;
      e3_read_q        <= 1'b0;
      source_read1_q   <= 1'b0;
      source_read2_q   <= 1'b0;
      req_en_q         <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        run_q            <= 1'b1;
        read_phase_q     <= 1'b1;
        bank_q           <= start_bank;
        kind_q           <= start_kind;
        dir_q            <= start_dir;
        commit_q         <= start_commit;
        source_addr_q    <= {TABLE_ADDR_W{1'b0}};
        source_left_q    <= start_kind ? SYMBOL_WORDS : BIT_WORDS;
        pick_index_q     <= {POS_W{1'b0}};
        picked_last_q    <= 1'b0;
        touched_q        <= {TABLE_WORDS{1'b0}};
        previous_valid_q <= 1'b0;
        fail_q           <= 1'b0;
        hit_q            <= {POSITIONS{1'b0}};
      end else begin
        read_phase_q <= !read_phase_q;
      end

      // source words
      if (source_read) begin
        source_addr_q <= source_addr_q + 1'b1;
        source_left_q <= source_left_q - 1'b1;
      end
      source_read1_q   <= source_read;
      source_read2_q   <= source_read1_q;
      source_count_q   <= source_kept + {1'b0, source_read2_q};
      source_pending_q <= (source_pending_q && !source_read2_q) || source_read;

      // pick
      if (pick) begin
        pick_valid_q  <= 1'b1;
        pick_index_q  <= pick_index_q + 1'b1;
        picked_last_q <= pick_index_q == last_index;
        pick_last_q   <= pick_index_q == last_index;
      end else if (entry_issue) begin
        pick_valid_q <= 1'b0;
      end

      // issue, with the permutation check
      e1_live_q  <= entry_issue;
      e1_write_q <= entry_issue && pick_in_range;
      e1_read_q  <= entry_issue && pick_read;
      if (entry_issue) begin
        hit_q[pick_value_q] <= 1'b1;
        if (!pick_in_range || hit_q[pick_value_q]) begin
          fail_q <= 1'b1;
        end
        if (pick_in_range) begin
          touched_q[pick_word] <= 1'b1;
          previous_valid_q     <= 1'b1;
          previous_word_q      <= pick_word;
        end
        if (pick_last_q) begin
          run_q <= 1'b0;
        end
      end

      // every read of the build must come back clean
      if (ram_perr) begin
        fail_q <= 1'b1;
      end

      e2_live_q  <= e1_live_q;
      e2_write_q <= e1_write_q;
      e2_read_q  <= e1_read_q;
      e3_live_q  <= e2_live_q;
      e3_write_q <= e2_write_q;
      e3_read_q  <= e2_read_q;

      // port: a read in a read cycle, the merged word in a write cycle
      req_en_q   <= source_read || (entry_issue && pick_read) || e3_write_q;
      req_we_q   <= e3_write_q;
      if (source_read) begin
        req_addr_q <= {dir_q, source_addr_q};
      end else if (entry_issue) begin
        req_addr_q <= {!dir_q, pick_word};
      end else begin
        req_addr_q <= {!dir_q, e3_word_q};
      end

      if (e3_live_q && e3_last_q) begin
        done_q    <= 1'b1;
        done_ok_q <= !fail_q && !ram_perr;
      end
    end
  end

  // source words come back behind the words still held
  always @(posedge clk) begin
    if (source_pop && source_count_q == 2'd2) begin
      source_head_q <= source_next_q;
    end
    if (source_read2_q && source_kept == 2'd0) begin
      source_head_q <= ram_rdata;
    end
    if (source_read2_q && source_kept == 2'd1) begin
      source_next_q <= ram_rdata;
    end
    if (pick) begin
      pick_entry_q <= pick_index_q;
      pick_value_q <= source_head_q[pick_slot*POS_W+:POS_W];
    end

    e1_same_q  <= pick_same;
    e1_last_q  <= pick_last_q;
    e1_entry_q <= pick_entry_q;
    e1_slot_q  <= pick_value_q[SLOT_W-1:0];
    e1_word_q  <= pick_word;

    e2_same_q  <= e1_same_q;
    e2_last_q  <= e1_last_q;
    e2_entry_q <= e1_entry_q;
    e2_slot_q  <= e1_slot_q;
    e2_word_q  <= e1_word_q;

    e3_same_q  <= e2_same_q;
    e3_last_q  <= e2_last_q;
    e3_entry_q <= e2_entry_q;
    e3_slot_q  <= e2_slot_q;
    e3_word_q  <= e2_word_q;
    if (e2_read_q) begin
      e3_rdata_q <= ram_rdata;
    end

    if (e3_write_q) begin
      last_word_q <= merged;
    end
  end

  assign active      = run_q || e1_live_q || e2_live_q || e3_live_q || req_en_q;
  assign bank        = bank_q;
  assign ram_en      = req_en_q;
  assign ram_we      = req_we_q;
  assign ram_addr    = req_addr_q;
  assign ram_wdata   = last_word_q;
  assign done        = done_q;
  assign done_ok     = done_ok_q;
  assign done_commit = commit_q;
  assign done_dir    = dir_q;
  assign done_bank   = bank_q;

endmodule
