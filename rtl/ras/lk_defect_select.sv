// Row-selection engine
module lk_defect_select
  import lk_pkg::*;
  import lk_defect_pkg::*;
#(
    // A smaller limit lets a testbench reach the fold-set overflow with short lists
    parameter int unsigned FOLD_LIMIT = FOLD_DEPTH
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              start_i,
    input  logic                                              probe_i,
    input  erasure_rec_t                                      probe_rec_i,
    input  profile_mask_t                                     start_mask_i,
    input  logic            [              2:0]               e_i,
    input  list_count_t                                       list_count_i,
    input  logic                                              list_overflow_i,
    output logic                                              list_re_o,
    output list_idx_t                                         list_raddr_o,
    input  erasure_rec_t                                      list_rdata_i,
    input  logic            [ NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    input  logic            [ NUM_PROFILES-1:0]               profile_installed_i,
    input  logic            [ NUM_PROFILES-1:0]               profile_free_i,
    output logic                                              busy_o,
    output logic                                              done_o,
    output logic                                              probe_done_o,
    output logic                                              probe_pass_o,
    output select_outcome_e                                   outcome_o,
    output profile_mask_t                                     mask_o,
    output fold_count_t                                       folded_o,
    output profile_id_t                                       profile_o,
    output logic                                              install_o,
    output logic            [CYCLE_COUNT_W-1:0]               cycles_o
);
  `include "lk_assert.svh"

  localparam int unsigned POPCOUNT_PARTS = NUM_ROWS / GROUP_ROWS;
  localparam int unsigned PART_W = $clog2(GROUP_ROWS + 1);
  localparam profile_id_t LAST_PROFILE = profile_id_t'(NUM_PROFILES - 1);
  localparam int unsigned FIRST_FREE = 1;
  localparam int unsigned LAST_FREE = NUM_PROFILES - 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SCAN,
    ST_SOLVE,
    ST_PICK,
    ST_CHECK,
    ST_PROFILE,
    ST_CHOOSE,
    ST_FINISH,
    ST_PROBE
  } state_e;

  typedef logic [RANK_W-1:0] rank_t;

  state_e                                            state_q;
  logic            [                2:0]             e_q;
  profile_mask_t                                     mask_q;
  erasure_rec_t    [     FOLD_DEPTH-1:0]             fold_q;
  fold_count_t                                       folded_q;
  select_outcome_e                                   outcome_q;
  profile_id_t                                       profile_q;
  logic                                              install_q;
  logic            [  CYCLE_COUNT_W-1:0]             cycles_q;
  logic                                              done_q;
  logic                                              probe_done_q;
  logic                                              probe_pass_q;

  // Record stream
  logic                                              issuing_q;
  logic                                              from_fold_q;
  list_count_t                                       issue_idx_q;
  list_count_t                                       stream_len_q;
  list_count_t                                       returned_q;
  logic                                              stream_busy_q;
  logic                                              read_valid_q;
  erasure_rec_t                                      feed_q;
  profile_mask_t                                     check_mask_q;
  logic                                              all_pass_q;
  logic                                              fail_found_q;
  erasure_rec_t                                      fail_rec_q;

  // First-word scan
  logic            [ERASURE_COUNT_W-1:0]             best_count_q;
  erasure_rec_t                                      best_rec_q;
  logic                                              too_many_q;

  // Profile choice
  profile_id_t                                       profile_idx_q;
  logic                                              profile_running_q;
  logic            [   NUM_PROFILES-1:0]             profile_pass_q;
  rank_t           [   NUM_PROFILES-1:0]             profile_rows_q;
  logic            [ POPCOUNT_PARTS-1:0][PART_W-1:0] part_rows_q;
  rank_t                                             mask_rows_q;
  logic                                              choice_found_q;
  profile_id_t                                       choice_q;

  logic                                              stream_start;
  logic                                              stream_from_fold;
  list_count_t                                       stream_len;
  profile_mask_t                                     stream_mask;
  logic                                              check_valid;
  erasure_rec_t                                      check_rec;
  logic                                              check_valid_out;
  erasure_rec_t                                      check_rec_out;
  logic                                              check_pass;
  logic            [         WORD_W-1:0]             check_deficient;
  logic            [         WORD_W-1:0]             check_erased;
  logic            [       NUM_ROWS-1:0]             check_bad_one;
  logic            [       NUM_ROWS-1:0]             check_bad_two;
  logic                                              score_clear;
  logic                                              score_pick;
  logic                                              score_idle;
  logic                                              score_done;
  logic                                              score_found;
  row_t                                              score_row;
  logic                                              result_valid;
  logic                                              last_result;
  profile_id_t                                       free_profile;
  logic                                              free_found;
  logic                                              add_row;
  rank_t                                             mask_rows;

  // Feed the check from the list RAM or from the fold table
  assign check_valid = read_valid_q && state_q != ST_SCAN;
  assign check_rec = from_fold_q ? feed_q : list_rdata_i;
  assign list_re_o = issuing_q && !from_fold_q;
  assign list_raddr_o = list_idx_t'(issue_idx_q);

  lk_defect_check u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (check_valid),
      .rec_i      (check_rec),
      .mask_i     (check_mask_q),
      .e_i        (e_q),
      .valid_o    (check_valid_out),
      .rec_o      (check_rec_out),
      .pass_o     (check_pass),
      .deficient_o(check_deficient),
      .erased_o   (check_erased),
      .bad_one_o  (check_bad_one),
      .bad_two_o  (check_bad_two)
  );

  lk_defect_score u_score (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (score_clear),
      .valid_i    (check_valid_out && state_q == ST_SOLVE),
      .deficient_i(check_deficient),
      .erased_i   (check_erased),
      .bad_one_i  (check_bad_one),
      .bad_two_i  (check_bad_two),
      .mask_i     (mask_q),
      .pick_i     (score_pick),
      .idle_o     (score_idle),
      .done_o     (score_done),
      .found_o    (score_found),
      .row_o      (score_row)
  );

  assign add_row = state_q == ST_PICK && score_done && score_found;

  // Count results from the scan or from the check
  assign result_valid = (state_q == ST_SCAN) ? read_valid_q : check_valid_out;
  assign last_result = result_valid && (returned_q + 1'b1 == stream_len_q);

  // Find the lowest free profile among 1 to 6
  always_comb begin
    free_found   = 1'b0;
    free_profile = LAST_PROFILE;
    for (int p = LAST_FREE; p >= FIRST_FREE; p--) begin
      if (profile_free_i[p]) begin
        free_found   = 1'b1;
        free_profile = profile_id_t'(p);
      end
    end
  end

  // Decide when a stream starts and what it carries
  always_comb begin
    stream_start = 1'b0;
    stream_from_fold = 1'b0;
    stream_len = list_count_i;
    stream_mask = mask_q;
    score_clear = 1'b0;
    score_pick = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        stream_start = start_i && list_count_i != '0 && !list_overflow_i;
        if (probe_i) begin
          stream_start = 1'b1;
          stream_from_fold = 1'b1;
          stream_len = list_count_t'(1);
          stream_mask = start_mask_i;
        end
      end
      ST_SCAN: begin
        if (!stream_busy_q && !too_many_q) begin
          stream_start = 1'b1;
          stream_from_fold = 1'b1;
          stream_len = list_count_t'(1);
          score_clear = 1'b1;
        end
      end
      ST_SOLVE: begin
        score_pick   = !stream_busy_q && score_idle && !all_pass_q;
        stream_start = !stream_busy_q && score_idle && all_pass_q;
      end
      ST_PICK: begin
        if (score_done && score_found) begin
          stream_start = 1'b1;
          stream_from_fold = 1'b1;
          stream_len = list_count_t'(folded_q);
          stream_mask[score_row] = 1'b1;
          score_clear = 1'b1;
        end
      end
      ST_CHECK: begin
        if (!stream_busy_q && !all_pass_q && 32'(folded_q) < FOLD_LIMIT) begin
          stream_start = 1'b1;
          stream_from_fold = 1'b1;
          stream_len = list_count_t'(folded_q) + 1'b1;
          score_clear = 1'b1;
        end else if (!stream_busy_q && all_pass_q) begin
          stream_start = profile_installed_i[0];
          stream_mask  = profile_mask_i[0];
        end
      end
      ST_PROFILE: begin
        if (!profile_running_q && profile_installed_i[profile_idx_q] && profile_idx_q != LAST_PROFILE)
        begin
          stream_start = 1'b1;
          stream_mask  = profile_mask_i[profile_idx_q];
        end
      end
      default: ;
    endcase
  end

  // Issue one record per cycle and collect the check results in list order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      from_fold_q <= 1'b0;
      issue_idx_q <= '0;
      stream_len_q <= '0;
      returned_q <= '0;
      stream_busy_q <= 1'b0;
      read_valid_q <= 1'b0;
      all_pass_q <= 1'b0;
      fail_found_q <= 1'b0;
    end else begin
      read_valid_q <= issuing_q;
      if (stream_start) begin
        issuing_q <= 1'b1;
        from_fold_q <= stream_from_fold;
        issue_idx_q <= '0;
        stream_len_q <= stream_len;
        returned_q <= '0;
        stream_busy_q <= 1'b1;
        all_pass_q <= 1'b1;
        fail_found_q <= 1'b0;
      end else begin
        if (issuing_q) begin
          issue_idx_q <= issue_idx_q + 1'b1;
          if (issue_idx_q + 1'b1 == stream_len_q) issuing_q <= 1'b0;
        end
        if (result_valid) begin
          returned_q <= returned_q + 1'b1;
          if (last_result) stream_busy_q <= 1'b0;
        end
        if (check_valid_out && !check_pass) begin
          all_pass_q   <= 1'b0;
          fail_found_q <= 1'b1;
        end
      end
    end
  end

  // Hold the fed record, the check mask, the first failing record and the mask's row count
  always_ff @(posedge clk_i) begin
    if (issuing_q) feed_q <= fold_q[FOLD_IDX_W'(issue_idx_q)];
    if (stream_start) check_mask_q <= stream_mask;
    if (check_valid_out && !check_pass && !fail_found_q) fail_rec_q <= check_rec_out;
    for (int unsigned q = 0; q < POPCOUNT_PARTS; q++) begin
      part_rows_q[q] <= PART_W'($countones(check_mask_q[q*GROUP_ROWS+:GROUP_ROWS]));
    end
    mask_rows_q <= mask_rows;
  end

  // Sum the row counts of the mask parts
  always_comb begin
    mask_rows = '0;
    for (int unsigned q = 0; q < POPCOUNT_PARTS; q++) mask_rows += rank_t'(part_rows_q[q]);
  end

  // Run the fold loop, the solves and the profile choice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      e_q <= '0;
      mask_q <= PROFILE0_MASK;
      fold_q <= '0;
      folded_q <= '0;
      outcome_q <= SELECT_NONE;
      profile_q <= '0;
      install_q <= 1'b0;
      cycles_q <= '0;
      done_q <= 1'b0;
      probe_done_q <= 1'b0;
      probe_pass_q <= 1'b0;
      best_count_q <= '0;
      best_rec_q <= '0;
      too_many_q <= 1'b0;
      profile_idx_q <= '0;
      profile_running_q <= 1'b0;
      profile_pass_q <= '0;
      profile_rows_q <= '0;
      choice_found_q <= 1'b0;
      choice_q <= '0;
    end else begin
      done_q <= 1'b0;
      probe_done_q <= 1'b0;
      if (state_q != ST_IDLE && state_q != ST_PROBE) cycles_q <= cycles_q + 1'b1;

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            e_q <= e_i;
            mask_q <= start_mask_i;
            folded_q <= '0;
            install_q <= 1'b0;
            cycles_q <= '0;
            best_count_q <= '0;
            too_many_q <= 1'b0;
            if (list_count_i == '0) begin
              outcome_q <= SELECT_EMPTY;
              profile_q <= '0;
              state_q   <= ST_FINISH;
            end else if (list_overflow_i) begin
              outcome_q <= SELECT_UNPROTECTABLE;
              profile_q <= LAST_PROFILE;
              state_q   <= ST_FINISH;
            end else begin
              state_q <= ST_SCAN;
            end
          end else if (probe_i) begin
            e_q <= e_i;
            fold_q[0] <= probe_rec_i;
            state_q <= ST_PROBE;
          end
        end

        // Check one record against the start mask, leaving the selection results alone
        ST_PROBE: begin
          if (!stream_busy_q) begin
            probe_done_q <= 1'b1;
            probe_pass_q <= all_pass_q;
            state_q <= ST_IDLE;
          end
        end

        // Keep the first record with the highest count and flag any count above 4 - e
        ST_SCAN: begin
          if (read_valid_q) begin
            if (list_rdata_i.count > best_count_q) begin
              best_count_q <= list_rdata_i.count;
              best_rec_q   <= list_rdata_i;
            end
            if (32'(list_rdata_i.count) + 32'(e_q) > MAX_ERASURES) too_many_q <= 1'b1;
          end
          if (!stream_busy_q && too_many_q) begin
            outcome_q <= SELECT_UNPROTECTABLE;
            profile_q <= LAST_PROFILE;
            state_q   <= ST_FINISH;
          end else if (!stream_busy_q) begin
            fold_q[0] <= best_rec_q;
            folded_q  <= fold_count_t'(1);
            state_q   <= ST_SOLVE;
          end
        end

        ST_SOLVE: begin
          if (score_pick) state_q <= ST_PICK;
          else if (stream_start) state_q <= ST_CHECK;
        end

        // Add the best row, or end the selection when no row scores above zero
        ST_PICK: begin
          if (add_row) begin
            mask_q[score_row] <= 1'b1;
            state_q <= ST_SOLVE;
          end else if (score_done) begin
            outcome_q <= SELECT_SOLVE_FAILED;
            profile_q <= LAST_PROFILE;
            state_q   <= ST_FINISH;
          end
        end

        // Fold the first failing record, or move on to the profile choice
        ST_CHECK: begin
          if (!stream_busy_q && !all_pass_q && 32'(folded_q) < FOLD_LIMIT) begin
            fold_q[FOLD_IDX_W'(folded_q)] <= fail_rec_q;
            folded_q <= folded_q + 1'b1;
            state_q <= ST_SOLVE;
          end else if (!stream_busy_q && !all_pass_q) begin
            outcome_q <= SELECT_OVERFLOWED;
            profile_q <= LAST_PROFILE;
            state_q   <= ST_FINISH;
          end else if (!stream_busy_q) begin
            outcome_q <= SELECT_SOLVED;
            profile_idx_q <= '0;
            profile_running_q <= profile_installed_i[0];
            profile_pass_q <= '0;
            state_q <= ST_PROFILE;
          end
        end

        // Check every installed profile against the whole list
        ST_PROFILE: begin
          if (stream_start) begin
            profile_running_q <= 1'b1;
          end else if (!profile_running_q || !stream_busy_q) begin
            profile_pass_q[profile_idx_q] <= profile_running_q && all_pass_q;
            profile_rows_q[profile_idx_q] <= mask_rows_q;
            profile_running_q <= 1'b0;
            profile_idx_q <= profile_idx_q + 1'b1;
            if (profile_idx_q == LAST_PROFILE) begin
              profile_idx_q <= '0;
              choice_found_q <= 1'b0;
              state_q <= ST_CHOOSE;
            end
          end
        end

        // Take the passing profile with the fewest rows, lowest number first
        ST_CHOOSE: begin
          if (profile_pass_q[profile_idx_q] &&
              (!choice_found_q || profile_rows_q[profile_idx_q] < profile_rows_q[choice_q])) begin
            choice_found_q <= 1'b1;
            choice_q <= profile_idx_q;
          end
          profile_idx_q <= profile_idx_q + 1'b1;
          if (profile_idx_q == LAST_PROFILE) state_q <= ST_FINISH;
        end

        ST_FINISH: begin
          if (outcome_q == SELECT_SOLVED) begin
            if (choice_found_q) begin
              profile_q <= choice_q;
            end else begin
              profile_q <= free_profile;
              install_q <= free_found;
            end
          end
          done_q  <= 1'b1;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy_o = state_q != ST_IDLE || done_q || probe_done_q;
  assign done_o = done_q;
  assign probe_done_o = probe_done_q;
  assign probe_pass_o = probe_pass_q;
  assign outcome_o = outcome_q;
  assign mask_o = mask_q;
  assign folded_o = folded_q;
  assign profile_o = profile_q;
  assign install_o = install_q;
  assign cycles_o = cycles_q;

  `LK_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE)
  `LK_ASSERT(ProbeWhenIdle, probe_i |-> state_q == ST_IDLE && !start_i)
  `LK_ASSERT(FoldSetBounded, 32'(folded_q) <= FOLD_LIMIT && FOLD_LIMIT <= FOLD_DEPTH)
  `LK_ASSERT(AddedRowIsNew, add_row |-> !mask_q[score_row] && score_row >= row_t'(BASE_ROWS))
  `LK_ASSERT(MaskHeldOutsidePick, state_q != ST_IDLE && state_q != ST_PICK |=> $stable(mask_q))
  `LK_ASSERT(ListReadInRange, list_re_o |-> issue_idx_q < list_count_i)
  `LK_ASSERT(StreamIdleAtStart, stream_start |-> !issuing_q && !read_valid_q && !check_valid_out)
  `LK_ASSERT(ResultsInOrder, result_valid |-> stream_busy_q && returned_q < stream_len_q)
  `LK_ASSERT(InstallOnlyFree, done_o && install_o |-> profile_free_i[profile_o])
endmodule
