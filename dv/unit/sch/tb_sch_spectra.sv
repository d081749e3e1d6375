module tb_sch_spectra;

  `include "pfd_defs.vh"

  localparam int Streams = PFD_NA + PFD_NU;
  localparam int Beats = PFD_N / 2;
  localparam int SampleWidth = 2 * PFD_SAMPLE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic                      fwd_push;
  logic [               3:0] fwd_push_stream;
  logic                      fft_fwd_valid;
  logic [               8:0] fft_fwd_addr;
  logic [    PFD_PAIR_W-1:0] fft_fwd_data;
  logic                      fft_fwd_last;
  logic [        PFD_NA-1:0] r_complete;
  logic                      pass_start;
  logic [        PFD_NU-1:0] pass_users;
  logic [        PFD_NA-1:0] pass_ants;
  logic [        PFD_NU-1:0] pass_fb;
  logic                      pass_eslot;
  logic                      pass_busy;
  logic                      est_rd_en;
  logic                      est_rd_slot;
  logic [               9:0] est_rd_addr;
  logic [   PFD_H_BUS_W-1:0] est_rd_h;
  logic                      sch_pass_valid;
  logic [               9:0] sch_pass_pos;
  logic                      sch_pass_first;
  logic                      sch_pass_last;
  logic [   PFD_H_BUS_W-1:0] sch_pass_h;
  logic [   PFD_R_BUS_W-1:0] sch_pass_r;
  logic [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  logic                      perr;

  pfd_sch_spectra u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (1'b0),
      .fwd_push       (fwd_push),
      .fwd_push_stream(fwd_push_stream),
      .fft_fwd_valid  (fft_fwd_valid),
      .fft_fwd_addr   (fft_fwd_addr),
      .fft_fwd_data   (fft_fwd_data),
      .fft_fwd_last   (fft_fwd_last),
      .r_complete     (r_complete),
      .pass_start     (pass_start),
      .pass_users     (pass_users),
      .pass_ants      (pass_ants),
      .pass_fb        (pass_fb),
      .pass_eslot     (pass_eslot),
      .pass_busy      (pass_busy),
      .est_rd_en      (est_rd_en),
      .est_rd_slot    (est_rd_slot),
      .est_rd_addr    (est_rd_addr),
      .est_rd_h       (est_rd_h),
      .sch_pass_valid (sch_pass_valid),
      .sch_pass_pos   (sch_pass_pos),
      .sch_pass_first (sch_pass_first),
      .sch_pass_last  (sch_pass_last),
      .sch_pass_h     (sch_pass_h),
      .sch_pass_r     (sch_pass_r),
      .sch_pass_vbar  (sch_pass_vbar),
      .perr           (perr)
  );

  // the estimates are not under test
  assign est_rd_h = '0;

  int unsigned seed;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int pause_percent = 10;
  int first_word_pause = 24;

  // sample of a position in the given transform of a stream
  function automatic logic [SampleWidth-1:0] sample(int stream, int generation, int position);
    return SampleWidth'((stream << 24) ^ (generation << 16) ^ (position * 37 + 11));
  endfunction

  // transforms started and not yet out, and the latest transform of each stream
  int queued_stream[$];
  int queued_generation[$];
  int generation[Streams];

  task automatic push(input int stream, input bit with_pass, input logic [PFD_NA-1:0] ants,
                      input logic [PFD_NU-1:0] fb);
    while (queued_stream.size() >= 2) @(posedge clk);
    generation[stream]++;
    queued_stream.push_back(stream);
    queued_generation.push_back(generation[stream]);
    fwd_push        <= 1'b1;
    fwd_push_stream <= 4'(stream);
    pass_start      <= with_pass;
    pass_ants       <= ants;
    pass_users      <= 8'hff;
    pass_fb         <= fb;
    @(posedge clk);
    fwd_push   <= 1'b0;
    pass_start <= 1'b0;
  endtask

  // forward engine, which pauses within a transform
  int stream;
  int version;
  int pause;

  initial begin
    fft_fwd_valid = 1'b0;
    fft_fwd_addr  = '0;
    fft_fwd_data  = '0;
    fft_fwd_last  = 1'b0;
    @(posedge rst_n);
    forever begin
      if (queued_stream.size() == 0) begin
        @(posedge clk);
      end else begin
        stream  = queued_stream[0];
        version = queued_generation[0];
        repeat (20) @(posedge clk);
        for (int beat = 0; beat < Beats; beat++) begin
          if (beat == 2) begin
            pause = first_word_pause;
          end else if ($urandom_range(99) < pause_percent) begin
            pause = $urandom_range(30, 1);
          end else begin
            pause = 0;
          end
          if (pause != 0) begin
            fft_fwd_valid <= 1'b0;
            fft_fwd_last  <= 1'b0;
            repeat (pause) @(posedge clk);
          end
          fft_fwd_valid <= 1'b1;
          fft_fwd_addr  <= 9'(beat);
          fft_fwd_data  <= {sample(stream, version, 2 * beat + 1), sample(stream, version, 2 * beat)};
          fft_fwd_last  <= beat == Beats - 1;
          @(posedge clk);
        end
        fft_fwd_valid <= 1'b0;
        fft_fwd_last  <= 1'b0;
        void'(queued_stream.pop_front());
        void'(queued_generation.pop_front());
      end
    end
  end

  // pass output against the samples of each stream's latest transform at the start of the pass
  int pass_generation[Streams];
  logic [PFD_NA-1:0] checked_ants;
  logic [PFD_NU-1:0] checked_fb;
  int next_position = 0;
  int passes_done = 0;

  always @(posedge clk) begin
    if (pass_start) begin
      pass_generation <= generation;
      checked_ants    <= pass_ants;
      checked_fb      <= pass_fb;
      next_position   <= 0;
    end
    if (rst_n && sch_pass_valid) begin
      checks++;
      if (sch_pass_pos != 10'(next_position)) begin
        errors++;
        $error("pass position %0d, expected %0d", sch_pass_pos, next_position);
      end
      for (int ant = 0; ant < PFD_NA; ant++) begin
        logic [SampleWidth-1:0] expected;
        expected = checked_ants[ant] ? sample(ant, pass_generation[ant], sch_pass_pos) : '0;
        if (sch_pass_r[ant*SampleWidth+:SampleWidth] !== expected) begin
          errors++;
          $error("pass position %0d antenna %0d: R %h, expected %h", sch_pass_pos, ant,
                 sch_pass_r[ant*SampleWidth+:SampleWidth], expected);
        end
      end
      for (int user = 0; user < PFD_NU; user++) begin
        logic [SampleWidth-1:0] expected;
        expected = checked_fb[user] ? sample(PFD_NA + user, pass_generation[PFD_NA+user], sch_pass_pos) : '0;
        if (sch_pass_vbar[user*SampleWidth+:SampleWidth] !== expected) begin
          errors++;
          $error("pass position %0d user %0d: Vbar %h, expected %h", sch_pass_pos, user,
                 sch_pass_vbar[user*SampleWidth+:SampleWidth], expected);
        end
      end
      next_position <= sch_pass_pos + 1;
      if (sch_pass_last) passes_done++;
    end
  end

  task automatic wait_pass_end();
    int passes_before = passes_done;
    while (passes_done == passes_before) @(posedge clk);
  endtask

  logic [PFD_NU-1:0] fb;
  int last_user;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // The forward engine of the block never pauses within a transform, and the environment checker
    // holds it to that. This testbench pauses it, after the first word of every transform and at
    // random, to show that the pass still stays behind the writer.
    $assertoff(0, tb_sch_spectra.u_dut.u_spectra_env_checker);
    $assertoff(0, tb_sch_spectra.u_dut.u_spectra_checker.pass_waits_first_word);

    fwd_push = 1'b0;
    fwd_push_stream = '0;
    pass_start = 1'b0;
    pass_users = '0;
    pass_ants = '0;
    pass_fb = '0;
    pass_eslot = 1'b0;
    for (int stream = 0; stream < Streams; stream++) generation[stream] = 0;

    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // front transforms, the pass starting with the last one
    for (int ant = 0; ant < PFD_NA; ant++) begin
      push(ant, ant == PFD_NA - 1, 4'hf, 8'h00);
      repeat (30) @(posedge clk);
    end
    wait_pass_end();

    // two iterations with soft symbols of some users
    for (int iteration = 0; iteration < 2; iteration++) begin
      fb = iteration == 0 ? 8'b0010_0101 : 8'b1101_0101;
      last_user = 7;
      for (int user = PFD_NU - 1; user >= 0; user--) begin
        if (fb[user]) begin
          last_user = user;
          break;
        end
      end
      for (int user = 0; user < PFD_NU; user++) begin
        if (fb[user]) begin
          push(PFD_NA + user, user == last_user, 4'hf, fb);
          repeat (30) @(posedge clk);
        end
      end
      wait_pass_end();
    end

    repeat (10) @(posedge clk);
    if (checks == 0 || errors != 0 || passes_done != 3) begin
      $fatal(1, "TEST FAILED tb_sch_spectra: %0d errors in %0d checks, %0d passes", errors, checks, passes_done);
    end
    $display("TEST PASSED tb_sch_spectra: %0d checks, 3 passes, forward output paused after its first word and at %0d%% of its beats",
             checks, pause_percent);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "TEST FAILED tb_sch_spectra: time-out, %0d passes", passes_done);
  end

endmodule
