// Directed and random tests

function automatic void progress(string text);
  $display("[%0t] %s: %s (%0d checks passed, %0d failed)", $time, test_name, text,
           env.scoreboard.passed, env.scoreboard.failed);
endfunction

// Identity registers on both sides
task automatic test_smoke();
  for (int s = 0; s < 2; s++) begin
    reg_read(s, REG_ID);
    reg_read(s, REG_CAPS);
  end
  wait_idle();
  setup_windows(0);
  write_dw(SIDE_E, 1, window_address(1, 64'h100), 4, 4'hF, 4'hF);
  write_dw(SIDE_H, 1, window_address(1, 64'h200), 4, 4'hF, 4'hF);
  read_dw(SIDE_E, 1, window_address(1, 64'h100), 4, 4'hF, 4'hF);
  read_dw(SIDE_H, 1, window_address(1, 64'h200), 4, 4'hF, 4'hF);
  wait_idle();
endtask

// Writes of every size through every window type, both directions
task automatic test_plain_writes();
  setup_windows();
  set_noise(20, 70, 80);
  for (int s = 0; s < 2; s++) begin
    int bars[3] = '{1, 2, 4};
    foreach (bars[b]) begin
      progress($sformatf("side %0d writes through BAR %0d", s, bars[b]));
      for (int i = 0; i < 40; i++) random_access(s, 1, bars[b], env.cfg[s].mps_bytes());
      wait_idle();
    end
  end
  progress("both directions at once");
  for (int i = 0; i < 200; i++) random_access(i % 2, 1, random_bar(), 256);
  wait_idle();
endtask

// Translation at the first and last DW of windows and segments
task automatic test_xlate_edges();
  setup_windows();
  for (int s = 0; s < 2; s++) begin
    progress($sformatf("side %0d window edges", s));
    for (int bar = 1; bar <= 2; bar++) begin
      bit [63:0] last = (64'h1 << window_log2(bar)) - 4;
      write_dw(s, bar, window_address(bar, 0), 1, 4'hF, 4'h0);
      write_dw(s, bar, window_address(bar, last), 1, 4'hF, 4'h0);
      write_dw(s, bar, window_address(bar, last - 60), 16, 4'hF, 4'hF);
      read_dw(s, bar, window_address(bar, 0), 1, 4'hF, 4'h0);
      read_dw(s, bar, window_address(bar, last), 1, 4'hF, 4'h0);
      // Address bits above the window must be ignored
      write_dw(s, bar, window_address(bar, 64'h40) | (64'h1 << (window_log2(bar) + 1)), 2, 4'hF,
               4'hF);
    end
    progress($sformatf("side %0d segment edges", s));
    for (int n = 0; n < 48; n += 7) begin
      bit [63:0] last = (64'h1 << SEGMENT_LOG2) - 4;
      write_dw(s, 4, segment_address(n, 0), 1, 4'hF, 4'h0);
      write_dw(s, 4, segment_address(n, last), 1, 4'hF, 4'h0);
      write_dw(s, 4, segment_address(n, last - 124), 32, 4'hF, 4'hF);
      read_dw(s, 4, segment_address(n, last - 12), 4, 4'hF, 4'hF);
      read_dw(s, 4, segment_address(n, 0), 2, 4'hE, 4'h7);
    end
    wait_idle();
  end
endtask

// Requester-ID table on side H
task automatic test_requester_filter();
  bit [15:0] ids[4] = '{16'h0200, 16'h0201, 16'h0202, 16'h0203};
  setup_windows();
  set_requester(SIDE_H, 0, ids[0], 1, 1, 0);
  set_requester(SIDE_H, 5, ids[1], 1, 0, 1);
  set_requester(SIDE_H, 7, ids[2], 0, 1, 1);
  set_requester(SIDE_H, 31, ids[3], 1, 1, 1);
  reg_write(SIDE_E, xlate_reg(SIDE_H, XLATE_REQUESTER_CTRL), 32'h1);
  reg_read(SIDE_E, xlate_reg(SIDE_H, XLATE_REQUESTER_CTRL));
  wait_idle();
  for (int i = 0; i < 4; i++) begin
    progress($sformatf("requester %04h", ids[i]));
    foreach (ids[k]) begin
      gva_tb_tlp tlp;
      int bar = (k % 2 == 0) ? 1 : 4;
      bit [63:0] address = (bar == 1) ? window_address(
          1, 64'h3000 + 64'(k * 64)
      ) : segment_address(
          k, 64'h80
      );
      tlp = new_request(SIDE_H, FMT_TYPE_MWR32, bar, address, 2, 4'hF, 4'hF);
      tlp.requester_id = ids[i];
      fill(tlp, 2);
      send(SIDE_H, tlp);
      tlp = new_request(SIDE_H, FMT_TYPE_MRD32, bar, address, 2, 4'hF, 4'hF);
      tlp.requester_id = ids[i];
      send(SIDE_H, tlp);
    end
    // Register reads are never filtered
    begin
      gva_tb_tlp tlp = new_request(SIDE_H, FMT_TYPE_MRD32, 0, BAR0_BASE[SIDE_H], 1, 4'hF, 4'h0);
      tlp.requester_id = ids[i];
      send(SIDE_H, tlp);
    end
    wait_idle();
  end
  reg_write(SIDE_E, requester_reg(SIDE_H, 5), {13'h0, 3'b111, 16'h0202});
  reg_read(SIDE_E, REG_ID);
  wait_idle();
  progress("entry added");
  begin
    gva_tb_tlp tlp = new_request(
        SIDE_H, FMT_TYPE_MRD32, 1, window_address(1, 64'h10), 1, 4'hF, 4'h0
    );
    tlp.requester_id = 16'h0202;
    send(SIDE_H, tlp);
  end
  for (int e = 0; e < 4; e++) reg_read(SIDE_H, counter_reg(e));
  reg_read(SIDE_E, peer_counter_reg(EVENT_REQUESTER_DENIED));
  wait_idle();
endtask

// Every malformed and unsupported case, with its counter and log
task automatic refused_case(int side, gva_tb_tlp tlp);
  reg_write(side, REG_FIRST_ERROR, 32'h8000_0000);
  send(side, tlp);
  wait_idle();
  reg_read(side, REG_FIRST_ERROR);
  reg_read(side, REG_FIRST_ERROR_HEADER, 2);
  reg_read(side, first_error_header_reg(2), 2);
endtask

task automatic test_malformed();
  gva_tb_tlp tlp;
  setup_windows();
  for (int s = 0; s < 2; s++) begin
    set_sizes(s, SIZE_256, SIZE_512);
    progress($sformatf("side %0d malformed", s));

    // Payload a beat shorter or longer than the length
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h1000), 8, 4'hF, 4'hF);
    fill(tlp, 4);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h1100), 2, 4'hF, 4'hF);
    fill(tlp, 6);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h1200), 64, 4'hF, 4'hF);
    fill(tlp, 60);
    refused_case(s, tlp);

    // Over max payload and max read request
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h2000), 65, 4'hF, 4'hF);
    fill(tlp, 65);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 1, window_address(1, 64'h2000), 129, 4'hF, 4'hF);
    refused_case(s, tlp);

    // 4 KiB crossing
    tlp = new_request(s, FMT_TYPE_MWR32, 2, window_address(2, 64'h2FF8), 4, 4'hF, 4'hF);
    fill(tlp, 4);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 2, window_address(2, 64'h2FFC), 2, 4'hF, 4'hF);
    refused_case(s, tlp);

    // Byte enable rules
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h3000), 1, 4'hF, 4'h1);
    fill(tlp, 1);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h3000), 2, 4'h0, 4'hF);
    fill(tlp, 2);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 1, window_address(1, 64'h3000), 3, 4'hF, 4'h0);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 1, window_address(1, 64'h3000), 1, 4'h3, 4'h8);
    refused_case(s, tlp);

    // Reserved encoding without data
    tlp = new_request(s, 8'h06, 1, window_address(1, 64'h3000), 1, 4'hF, 4'h0);
    refused_case(s, tlp);

    // Reserved encoding with data
    tlp = new_request(s, 8'h46, 1, window_address(1, 64'h3000), 6, 4'hF, 4'hF);
    fill(tlp, 6);
    refused_case(s, tlp);
    wait_idle();

    progress($sformatf("side %0d unsupported types", s));
    tlp = new_request(s, 8'h30, 1, 64'h0, 1, 4'h0, 4'h0);
    tlp.length = 0;
    refused_case(s, tlp);
    tlp = new_request(s, 8'h70, 1, 64'h0, 1, 4'h0, 4'h0);
    fill(tlp, 1);
    refused_case(s, tlp);
    for (int k = 0; k < 4; k++) begin
      bit [7:0] types[4] = '{8'h01, 8'h02, 8'h04, 8'h05};
      tlp = new_request(s, types[k], 1, window_address(1, 64'h3000), 1, 4'hF, 4'h0);
      refused_case(s, tlp);
    end
    for (int k = 0; k < 3; k++) begin
      bit [7:0] types[3] = '{8'h42, 8'h44, 8'h4C};
      tlp = new_request(s, types[k], 1, window_address(1, 64'h3000), 1, 4'hF, 4'h0);
      tlp.tag = 8'(next_tag[s]++);
      fill(tlp, 1);
      refused_case(s, tlp);
    end

    // Locked and unmatched completions
    tlp = new();
    tlp.fmt_type = FMT_TYPE_CPLLK;
    tlp.requester_id = env.cfg[s].bdf;
    tlp.tag = 8'h03;
    tlp.byte_count = 12'd4;
    refused_case(s, tlp);
    tlp = new();
    tlp.fmt_type = FMT_TYPE_CPLD;
    tlp.requester_id = env.cfg[s].bdf;
    tlp.tag = 8'h1F;
    tlp.length = 1;
    tlp.byte_count = 12'd4;
    fill(tlp, 1);
    refused_case(s, tlp);
    wait_idle();

    progress($sformatf("side %0d refused windows", s));
    tlp = new_request(s, FMT_TYPE_MWR32, 0, BAR0_BASE[s] | 64'h100, 3, 4'hF, 4'hF);
    fill(tlp, 3);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 0, BAR0_BASE[s] | 64'h100, 4, 4'hF, 4'hF);
    refused_case(s, tlp);
    for (int k = 0; k < 4; k++) begin
      int bars[4] = '{3, 5, 6, 7};
      tlp = new_request(s, FMT_TYPE_MWR32, bars[k], window_address(bars[k], 64'h40), 1, 4'hF, 4'h0);
      fill(tlp, 1);
      refused_case(s, tlp);
      tlp = new_request(s, FMT_TYPE_MRD32, bars[k], window_address(bars[k], 64'h40), 1, 4'hF, 4'h0);
      refused_case(s, tlp);
    end

    // Upper half of the LUT window
    tlp = new_request(s, FMT_TYPE_MRD32, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)), 1, 4'hF, 4'h0);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) | 64'h100, 8,
                      4'hF, 4'hF);
    fill(tlp, 8);
    refused_case(s, tlp);

    // Segment valid, read and write enables, and sealed
    tlp =
        new_request(s, FMT_TYPE_MWR32, 4, segment_address(SEGMENT_INVALID, 64'h40), 1, 4'hF, 4'h0);
    fill(tlp, 1);
    refused_case(s, tlp);
    tlp =
        new_request(s, FMT_TYPE_MRD32, 4, segment_address(SEGMENT_INVALID, 64'h40), 1, 4'hF, 4'h0);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 4, segment_address(SEGMENT_WRITE_ONLY, 64'h40), 1, 4'hF,
                      4'h0);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 4, segment_address(SEGMENT_READ_ONLY, 64'h40), 1, 4'hF,
                      4'h0);
    fill(tlp, 1);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MWR32, 4, segment_address(SEGMENT_SEALED, 64'h0), 64, 4'hF, 4'hF);
    fill(tlp, 64);
    if (s == SIDE_E) begin
      refused_case(s, tlp);
    end else begin
      // A whole record of data from the host is held in a buffer until its metadata comes
      reg_write(s, REG_FIRST_ERROR, 32'h8000_0000);
      send(s, tlp);
      wait_idle();
      reg_read(s, REG_FIRST_ERROR);
      reg_read(SIDE_E, HOLD_STATUS);
    end

    // A poisoned host piece keeps the piece rules, because poison beside a rule break is open
    tlp = new_request(s, FMT_TYPE_MWR32, 4, segment_address(SEGMENT_SEALED, 64'h100),
                      (s == SIDE_E) ? 4 : 16, 4'hF, 4'hF);
    tlp.ep = 1;
    fill(tlp, (s == SIDE_E) ? 4 : 16);
    refused_case(s, tlp);
    // Only a host read of a sealed segment is refused, since the enclave's is a sealed read
    tlp = new_request(s, FMT_TYPE_MRD32, 4, segment_address(SEGMENT_SEALED, 64'h0), 64, 4'hF, 4'hF);
    if (s == SIDE_H) refused_case(s, tlp);

    // Disabled window
    reg_write(SIDE_E, direct_ctrl_reg(s, 1), 32'(DIRECT1_LOG2) << 8);
    read_back();
    tlp = new_request(s, FMT_TYPE_MWR32, 2, window_address(2, 64'h40), 1, 4'hF, 4'h0);
    fill(tlp, 1);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 2, window_address(2, 64'h40), 1, 4'hF, 4'h0);
    refused_case(s, tlp);
    wait_idle();

    // Bus master enable of the other controller
    progress($sformatf("side %0d with the other side's bus master enable clear", s));
    env.cfg[1-s].bus_master_enable = 0;
    wait_cycles(4);
    tlp = new_request(s, FMT_TYPE_MWR32, 1, window_address(1, 64'h40), 1, 4'hF, 4'h0);
    fill(tlp, 1);
    refused_case(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 1, window_address(1, 64'h40), 1, 4'hF, 4'h0);
    refused_case(s, tlp);
    wait_idle();
    env.cfg[1-s].bus_master_enable = 1;
    wait_cycles(4);

    // Counters of this side, and of side H from side E
    for (int e = 0; e < 16; e++) reg_read(s, counter_reg(e));
    wait_idle();
  end
  for (int e = 0; e < 16; e++) reg_read(SIDE_E, peer_counter_reg(e));
  wait_idle();
endtask

// Poisoned writes pass plain windows with EP set
task automatic test_poisoned();
  setup_windows();
  for (int i = 0; i < 60; i++) begin
    gva_tb_tlp tlp;
    int side = i % 2;
    int bar = random_bar();
    bit [63:0] address = (bar == 4) ? segment_address(
        i % 40, 64'(i * 64)
    ) : window_address(
        bar, 64'(i * 256)
    );
    tlp = new_request(side, FMT_TYPE_MWR32, bar, address, 1 + i % 32, 4'hF,
                      (i % 32 == 0) ? 4'h0 : 4'hF);
    tlp.ep = (i % 3 != 0);
    fill(tlp, 1 + i % 32);
    send(side, tlp);
  end
  wait_idle();
  for (int s = 0; s < 2; s++) for (int e = 0; e < 8; e++) reg_read(s, counter_reg(e));
  wait_idle();
endtask

// Splits at max payload sizes 128, 256 and 512
task automatic test_mps_split();
  size_code_e sizes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  setup_windows();
  set_noise(10, 80, 100);
  foreach (sizes[a]) begin
    foreach (sizes[b]) begin
      set_sizes(SIDE_E, sizes[a], SIZE_512);
      set_sizes(SIDE_H, sizes[b], SIZE_512);
      progress($sformatf(
               "max payload E %0d H %0d", env.cfg[SIDE_E].mps_bytes(), env.cfg[SIDE_H].mps_bytes()
               ));
      for (int s = 0; s < 2; s++) begin
        int mps = env.cfg[s].mps_bytes();
        // Full-size writes at several alignments
        for (int k = 0; k < 7; k++) begin
          int alignments[7] = '{0, 4, 60, 64, 124, 252, 508};
          if (alignments[k] + mps <= 4096) begin
            access_bytes(s, 1, 1, window_address(1, 64'h8000 + 64'(alignments[k])), mps);
            access_bytes(s, 1, 2, window_address(2, 64'h1_0000 + 64'(alignments[k]) + 64'(a * 4096)
                         ), mps - 3);
            access_bytes(s, 1, 4, segment_address(a * 3 + b, 64'(alignments[k]) + 64'h1), mps - 1);
          end
        end
        for (int i = 0; i < 10; i++) random_access(s, 1, random_bar(), mps);
      end
      wait_idle();
    end
  end
endtask

// Forwarded reads of 1 byte to 4 KiB at several alignments and read request sizes
task automatic test_reads();
  size_code_e read_sizes[6] = '{SIZE_128, SIZE_256, SIZE_512, SIZE_1024, SIZE_2048, SIZE_4096};
  size_code_e payloads[3] = '{SIZE_128, SIZE_256, SIZE_512};
  int lengths[10] = '{1, 3, 4, 60, 64, 100, 256, 257, 1000, 4096};
  int alignments[4] = '{0, 1, 4, 60};
  setup_windows();
  set_noise(10, 80, 100);
  foreach (read_sizes[m]) begin
    for (int s = 0; s < 2; s++) begin
      set_sizes(s, payloads[(m+s)%3], SIZE_4096);
      set_sizes(1 - s, payloads[m%3], read_sizes[m]);
      env.cfg[1-s].rcb = (m % 2 == 0) ? 64 : 128;
      progress($sformatf(
               "side %0d reads, egress max read request %0d, requester max payload %0d",
               s,
               env.cfg[1-s].mrrs_bytes(),
               env.cfg[s].mps_bytes()
               ));
      foreach (lengths[l]) begin
        foreach (alignments[a]) begin
          int bytes = lengths[l];
          int start = alignments[a];
          if (start + bytes > 4096) start = 0;
          access_bytes(s, 0, (l % 2 == 0) ? 1 : 2, window_address(
                       (l % 2 == 0) ? 1 : 2, 64'((l * 4 + a) * 4096 + start)), bytes);
        end
      end
      access_bytes(s, 0, 4, segment_address(3, 64'h0), 4096);
      access_bytes(s, 0, 4, segment_address(4, 64'h7F1), 1000);
      wait_idle(60000);
    end
  end
endtask

// Register services from both sides
task automatic test_registers();
  setup_windows();
  set_noise(10, 80, 60);

  progress("identity, link events since reset and scratchpads");
  for (int s = 0; s < 2; s++) begin
    reg_read(s, REG_ID);
    reg_read(s, REG_CAPS);
    reg_read(s, REG_LINK_EVENT);
  end
  wait_idle();
  for (int i = 0; i < 16; i++) reg_write(i % 2, scratchpad_reg(i), 32'h1111_0000 * i + 32'(i));
  reg_write(SIDE_H, scratchpad_reg(1), 32'hAABB_CCDD, 4'b0101);
  reg_write2(SIDE_E, scratchpad_reg(4), 32'h0102_0304, 32'h0506_0708);
  for (int i = 0; i < 16; i++) reg_read(1 - i % 2, scratchpad_reg(i));
  reg_read(SIDE_H, scratchpad_reg(4), 2);
  reg_read(SIDE_E, scratchpad_reg(1), 1, 4'b0110);
  wait_idle();

  progress("doorbells");
  for (int s = 0; s < 2; s++) begin
    reg_write(1 - s, REG_VECTOR_DOORBELL, 32'(7 + s));
    reg_write(1 - s, REG_DOORBELL_MASK, 32'hFFFF_00F0);
    reg_read(1 - s, REG_DOORBELL_MASK);
    wait_idle();
    reg_write(s, REG_DOORBELL_RING, 32'h0000_0015);
    reg_read(s, REG_DOORBELL_RING);
    wait_idle();

    // Ring doorbell 2 again while its status bit is set, which must request the interrupt again
    reg_write(s, REG_DOORBELL_RING, 32'h0000_0004);
    wait_idle();
    reg_read(1 - s, REG_DOORBELL_STATUS);
    reg_write(1 - s, REG_DOORBELL_STATUS, 32'h0000_0001);
    reg_read(1 - s, REG_DOORBELL_STATUS);
    reg_write(s, REG_DOORBELL_RING, 32'h0001_0000);
    reg_read(1 - s, REG_DOORBELL_STATUS);
    wait_idle();
    reg_write(1 - s, REG_DOORBELL_MASK, 32'h0000_0000);
    reg_read(1 - s, REG_DOORBELL_STATUS);
    wait_idle();
  end

  progress("messages");
  for (int s = 0; s < 2; s++) begin
    reg_write(1 - s, REG_VECTOR_MESSAGE, 32'd12);
    reg_write(1 - s, REG_MESSAGE_MASK, 32'h0000_0002);

    // Settle the mask and vector first, because the other side's messages may pass them
    reg_read(1 - s, REG_MESSAGE_MASK);
    wait_idle();
    for (int i = 0; i < 4; i++) reg_write(s, message_out_reg(i), 32'hC0DE_0000 + 32'(i + 16 * s));
    reg_write(s, message_out_reg(1), 32'h0000_BEEF, 4'b0011);
    wait_idle();

    // Send message 3 again while its status bit is set, which must request the interrupt again
    reg_write(s, message_out_reg(3), 32'hC0DE_0100 + 32'(s));
    wait_idle();
    for (int i = 0; i < 4; i++) reg_read(1 - s, message_in_reg(i));
    reg_read(1 - s, REG_MESSAGE_STATUS);
    wait_idle();
    reg_write(1 - s, REG_MESSAGE_STATUS, 32'h0000_0005);
    reg_read(1 - s, REG_MESSAGE_STATUS);
    reg_write(1 - s, REG_MESSAGE_MASK, 32'h0000_0000);
    wait_idle();
  end

  progress("counters, first error and the error interrupt");
  for (int s = 0; s < 2; s++) begin
    gva_tb_tlp tlp;
    reg_write(s, REG_VECTOR_ERROR, 32'd20 + 32'(s));
    reg_write(s, REG_ERROR_MASK, 32'h0);
    reg_write(s, REG_FIRST_ERROR, 32'h8000_0000);
    tlp = new_request(s, FMT_TYPE_MWR32, 3, window_address(3, 64'h80), 1, 4'hF, 4'h0);
    fill(tlp, 1);
    send(s, tlp);
    tlp = new_request(s, FMT_TYPE_MRD32, 6, window_address(6, 64'h80), 1, 4'hF, 4'h0);
    send(s, tlp);
    reg_read(s, REG_FIRST_ERROR);
    for (int i = 0; i < 4; i++) reg_read(s, first_error_header_reg(i));
    reg_read(s, counter_reg(EVENT_UNSUPPORTED_POSTED));
    reg_read(s, counter_reg(EVENT_UR_SENT));
    wait_idle();
    reg_write(s, counter_reg(EVENT_UNSUPPORTED_POSTED), 32'h0);
    reg_write(s, REG_FIRST_ERROR, 32'h8000_0000);
    reg_read(s, counter_reg(EVENT_UNSUPPORTED_POSTED));
    reg_read(s, counter_reg(EVENT_UR_SENT));
    reg_read(s, REG_FIRST_ERROR);
    wait_idle();
    reg_write(s, REG_ERROR_MASK, 32'h1);
  end

  progress("host view of the enclave-only controls");
  reg_write(SIDE_E, requester_reg(SIDE_H, 2), {13'h0, 3'b101, 16'h0277});
  read_back();
  for (int i = 0; i < 12; i++) reg_read(SIDE_H, REG_XLATE_H + reg_offset_t'(4 * i));
  for (int i = 0; i < 12; i++) reg_read(SIDE_H, REG_XLATE_E + reg_offset_t'(4 * i));
  for (int n = 0; n < 64; n += 9) begin
    reg_read(SIDE_H, segment_reg(SIDE_H, n, SEGMENT_CTRL), 2);
    reg_read(SIDE_H, segment_reg(SIDE_H, n, SEGMENT_BASE_HI), 2);
    reg_read(SIDE_H, segment_reg(SIDE_E, n, SEGMENT_CTRL), 2);
  end
  reg_read(SIDE_H, requester_reg(SIDE_H, 2));
  reg_read(SIDE_H, requester_reg(SIDE_E, 2));
  reg_read(SIDE_H, REG_TIME_BASE);
  reg_read(SIDE_H, peer_counter_reg(EVENT_MALFORMED));
  reg_read(SIDE_E, REG_TIME_BASE);
  reg_read(SIDE_E, REG_CPL_TIMEOUT);
  wait_idle();
  progress("host writes to enclave-only controls are ignored");
  reg_write(SIDE_H, direct_ctrl_reg(SIDE_H, 0), 32'h0);
  reg_write(SIDE_H, direct_base_lo_reg(SIDE_H, 0), 32'hDEAD_0000);
  reg_write(SIDE_H, direct_ctrl_reg(SIDE_E, 0), 32'h0);
  reg_write(SIDE_H, segment_reg(SIDE_H, 0, SEGMENT_CTRL), 32'h0);
  reg_write(SIDE_H, requester_reg(SIDE_H, 2), 32'h0);
  reg_write(SIDE_H, REG_TIME_BASE, 32'h5);
  reg_write(SIDE_H, REG_CPL_TIMEOUT, 32'h60);
  reg_read(SIDE_H, REG_ID);
  wait_idle();
  reg_read(SIDE_E, direct_ctrl_reg(SIDE_H, 0));
  reg_read(SIDE_E, direct_base_lo_reg(SIDE_H, 0));
  reg_read(SIDE_E, direct_ctrl_reg(SIDE_E, 0));
  reg_read(SIDE_E, segment_reg(SIDE_H, 0, SEGMENT_CTRL));
  reg_read(SIDE_E, requester_reg(SIDE_H, 2));
  reg_read(SIDE_E, REG_TIME_BASE);
  reg_read(SIDE_E, REG_CPL_TIMEOUT);
  write_dw(SIDE_H, 1, window_address(1, 64'h500), 2, 4'hF, 4'hF);
  write_dw(SIDE_H, 4, segment_address(0, 64'h500), 2, 4'hF, 4'hF);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd100);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd200);
  reg_read(SIDE_E, REG_TIME_BASE);
  reg_read(SIDE_E, REG_CPL_TIMEOUT);
  wait_idle();

  progress("link status");
  for (int s = 0; s < 2; s++) reg_read(s, REG_LINK_STATUS);
  wait_idle();
endtask

// Skew one side per round with valid gaps, TX backpressure and a stall of a few cycles
int skew_late;
int skew_stall;

task automatic skew_sides(int round);
  int gaps[3] = '{0, 30, 60};
  int ready[3] = '{100, 40, 15};
  skew_late  = round % 2;
  skew_stall = (round / 2) % 6;
  set_noise(0, 100, 100);
  env.cfg[skew_late].rx_gap_pct   = gaps[round%3];
  env.cfg[skew_late].tx_ready_pct = ready[(round/2)%3];
endtask

function automatic gva_tb_tlp reg_write_tlp(int side, reg_offset_t offset, bit [31:0] value);
  gva_tb_tlp tlp = new_request(
      side, FMT_TYPE_MWR32, 0, BAR0_BASE[side] | 64'(offset), 1, 4'hF, 4'h0
  );
  tlp.payload.push_back(value);
  return tlp;
endfunction

// Offer one access per side, the late side's behind reads that wait for its slow TX
task automatic collide(int round, gva_tb_tlp access_e, gva_tb_tlp access_h);
  gva_tb_tlp access[2] = '{access_e, access_h};
  for (int i = 0; i < round % 3; i++) reg_read(skew_late, REG_ID);
  send(1 - skew_late, access[1-skew_late]);
  wait_cycles(skew_stall);
  send(skew_late, access[skew_late]);
endtask

// Offer two accesses on one side, the second after a stall
task automatic in_turn(int side, gva_tb_tlp first, gva_tb_tlp second);
  send(side, first);
  wait_cycles(skew_stall);
  send(side, second);
endtask

// Settle every register write of both sides
task automatic settle();
  wait_idle();
  set_noise(0, 100, 100);
  reg_read(SIDE_E, REG_ID);
  reg_read(SIDE_H, REG_ID);
  wait_idle();
endtask

function automatic gva_tb_tlp unsupported_write(int side);
  gva_tb_tlp tlp = new_request(side, FMT_TYPE_MWR32, 3, window_address(3, 64'h80), 1, 4'hF, 4'h0);
  fill(tlp, 1);
  return tlp;
endfunction

function automatic gva_tb_tlp unexpected_completion(int side);
  gva_tb_tlp tlp = new();
  tlp.fmt_type = FMT_TYPE_CPLD;
  tlp.requester_id = env.cfg[side].bdf;
  tlp.tag = 8'h1F;
  tlp.length = 1;
  tlp.byte_count = 12'd4;
  fill(tlp, 1);
  return tlp;
endfunction

// Accesses that meet in the same cycle, with the two sides' timing skewed
task automatic test_collisions();
  int rounds = 12;
  setup_windows(0);
  set_noise(0, 100, 100);
  for (int s = 0; s < 2; s++) begin
    reg_write(s, REG_VECTOR_DOORBELL, 32'd6 + 32'(s));
    reg_write(s, REG_VECTOR_MESSAGE, 32'd16 + 32'(s));
    reg_write(s, REG_DOORBELL_MASK, 32'h0);
    reg_write(s, REG_MESSAGE_MASK, 32'h0);
  end
  settle();

  for (int round = 0; round < rounds; round++) begin
    int pad = round % 16;
    skew_sides(round);
    progress($sformatf("round %0d: scratchpad %0d written by both sides, side %0d late by %0d",
                       round, pad, skew_late, skew_stall));
    collide(round, reg_write_tlp(SIDE_E, scratchpad_reg(pad), 32'hE000_0000 + 32'(round)),
            reg_write_tlp(SIDE_H, scratchpad_reg(pad), 32'hF000_0000 + 32'(round)));
    reg_read(SIDE_E, scratchpad_reg(pad));
    reg_read(SIDE_H, scratchpad_reg(pad));
    settle();
    reg_read(SIDE_E, scratchpad_reg(pad));
    reg_read(SIDE_H, scratchpad_reg(pad));
    settle();
  end

  for (int round = 0; round < rounds; round++) begin
    int owner = (round / 2) % 2;
    int ringer = 1 - owner;
    bit [31:0] bit_value = 32'h1 << (round % 32);
    gva_tb_tlp access[2];
    skew_sides(round);
    progress($sformatf("round %0d: side %0d rings while side %0d clears, side %0d late by %0d",
                       round, ringer, owner, skew_late, skew_stall));
    access[ringer] = reg_write_tlp(ringer, REG_DOORBELL_RING, bit_value);
    access[owner] = reg_write_tlp(owner, REG_DOORBELL_STATUS, bit_value);
    collide(round, access[SIDE_E], access[SIDE_H]);
    reg_read(owner, REG_DOORBELL_STATUS);
    settle();
    reg_write(owner, REG_DOORBELL_STATUS, 32'hFFFF_FFFF);
    reg_read(owner, REG_DOORBELL_STATUS);
    settle();
  end

  for (int round = 0; round < rounds; round++) begin
    int owner = (round / 2) % 2;
    int sender = 1 - owner;
    int index = round % 4;
    gva_tb_tlp access[2];
    skew_sides(round);
    progress($sformatf("round %0d: side %0d sends message %0d while side %0d clears it", round,
                       sender, index, owner));
    access[sender] = reg_write_tlp(sender, message_out_reg(index), 32'hC0DE_0000 + 32'(round));
    access[owner] = reg_write_tlp(owner, REG_MESSAGE_STATUS, 32'h1 << index);
    collide(round, access[SIDE_E], access[SIDE_H]);
    reg_read(owner, REG_MESSAGE_STATUS);
    reg_read(owner, message_in_reg(index));
    settle();
    reg_write(owner, REG_MESSAGE_STATUS, 32'hF);
    reg_read(owner, REG_MESSAGE_STATUS);
    settle();
  end

  for (int round = 0; round < rounds; round++) begin
    int side = (round / 2) % 2;
    reg_offset_t counter = counter_reg(EVENT_UNSUPPORTED_POSTED);
    skew_sides(round);
    progress($sformatf("round %0d: side %0d clears a counter beside its event", round, side));
    if (round % 2 == 0) in_turn(side, reg_write_tlp(side, counter, 32'h0), unsupported_write(side));
    else in_turn(side, unsupported_write(side), reg_write_tlp(side, counter, 32'h0));
    reg_read(side, counter);
    settle();
    reg_read(side, counter);
    settle();
  end

  for (int round = 0; round < rounds; round++) begin
    int side = (round / 2) % 2;
    gva_tb_tlp clear = reg_write_tlp(side, REG_FIRST_ERROR, 32'h8000_0000);
    skew_sides(round);
    progress($sformatf("round %0d: side %0d clears FIRST_ERROR beside an error", round, side));
    if (round % 2 == 0) in_turn(side, clear, unsupported_write(side));
    else in_turn(side, unexpected_completion(side), clear);
    reg_read(side, REG_FIRST_ERROR);
    reg_read(side, REG_FIRST_ERROR_HEADER, 2);
    settle();
  end

  for (int round = 0; round < rounds; round++) begin
    int side = (round / 2) % 2;
    skew_sides(round);
    progress($sformatf("round %0d: side %0d logs a decode error beside a completion error", round,
                       side));
    reg_write(side, REG_FIRST_ERROR, 32'h8000_0000);
    settle();
    skew_sides(round);
    in_turn(side, unexpected_completion(side), unsupported_write(side));
    reg_read(side, REG_FIRST_ERROR);
    for (int i = 0; i < 4; i++) reg_read(side, first_error_header_reg(i));
    settle();
  end
endtask

// Credit starvation and backpressure on every stream
task automatic test_credits();
  setup_windows();
  for (int s = 0; s < 2; s++) begin
    env.cfg[s].own_write_pct = 40;
    env.cfg[s].window = '{2, 20, 2, 4, 2, 24};
  end
  set_noise(20, 40, 30);
  progress("small credit windows with own consumption");
  for (int i = 0; i < 120; i++) begin
    random_access(i % 2, $urandom_range(1), random_bar(), 256);
  end
  wait_idle(80000);

  progress("posted credits withheld on H");
  env.cfg[SIDE_H].withhold[0] = 1;
  env.cfg[SIDE_H].withhold[1] = 1;
  for (int i = 0; i < 20; i++) random_access(SIDE_E, 1, 1, 128);
  wait_cycles(2000);
  env.cfg[SIDE_H].withhold[0] = 0;
  env.cfg[SIDE_H].withhold[1] = 0;
  wait_idle(40000);

  progress("NP credits withheld on H, posted writes pass the stalled reads");
  env.cfg[SIDE_H].withhold[2] = 1;
  for (int i = 0; i < 8; i++) random_access(SIDE_E, 0, 1, 64);
  wait_cycles(200);
  for (int i = 0; i < 8; i++) random_access(SIDE_E, 1, 2, 64);
  begin
    int waited = 0;
    while (env.scoreboard.posted[SIDE_H].size() > 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    env.scoreboard.check(env.scoreboard.posted[SIDE_H].size() == 0,
                         "posted writes held behind reads without NP credit");
  end
  env.cfg[SIDE_H].withhold[2] = 0;
  wait_idle(40000);

  progress("completion credits withheld on E");
  env.cfg[SIDE_E].withhold[4] = 1;
  env.cfg[SIDE_E].withhold[5] = 1;
  for (int i = 0; i < 8; i++) random_access(SIDE_E, 0, 4, 512);
  for (int i = 0; i < 4; i++) reg_read(SIDE_E, scratchpad_reg(i));
  wait_cycles(1500);
  env.cfg[SIDE_E].withhold[4] = 0;
  env.cfg[SIDE_E].withhold[5] = 0;
  wait_idle(40000);

  progress("small RX credits and a slow TX");
  for (int s = 0; s < 2; s++) begin
    env.cfg[s].ph_advertised  = 2;
    env.cfg[s].pd_advertised  = 32;
    env.cfg[s].nph_advertised = 4;
  end
  wait_idle();
  env.reset_credits();
  set_noise(0, 10, 10);
  for (int i = 0; i < 60; i++) random_access(i % 2, $urandom_range(1), random_bar(), 256);
  wait_idle(200000);
endtask

// Link down in mid-traffic
localparam int LINK_CREDIT_DELAY = 150;

task automatic link_cycle(int lost);
  int peer = 1 - lost;
  setup_windows();
  set_noise(10, 70, 70);
  reg_write(peer, REG_LINK_EVENT_MASK, 32'h0);
  reg_write(peer, REG_LINK_EVENT, 32'h3);
  reg_write(peer, REG_VECTOR_LINK, 32'd9);
  wait_idle();
  progress($sformatf("traffic both ways before side %0d goes down", lost));
  for (int i = 0; i < 80; i++) random_access(i % 2, $urandom_range(1), random_bar(), 256);
  wait_cycles(300);
  progress($sformatf("side %0d link down", lost));
  env.cfg[lost].requests.delete();
  while (env.rx_busy[lost] != 0) @(posedge clk);
  env.set_link(lost, 0);
  for (int i = 0; i < 20; i++) random_access(peer, 1, random_bar(), 256);
  wait_cycles(200);
  reg_read(peer, REG_LINK_STATUS);
  reg_read(peer, REG_LINK_EVENT);
  wait_idle(40000);
  for (int e = 0; e < 10; e++) reg_read(peer, counter_reg(e));
  wait_idle(40000);
  // Return credits late after the link comes up, so that the credit limits, which both ends
  // count afresh from the initial advertisement, bind on the side that was lost
  progress($sformatf("side %0d link up, its credits returned %0d cycles late", lost,
                     LINK_CREDIT_DELAY));
  env.cfg[lost].credit_return_delay = LINK_CREDIT_DELAY;
  env.set_link(lost, 1);
  wait_cycles(50);
  reg_read(peer, REG_LINK_STATUS);
  reg_read(peer, REG_LINK_EVENT);
  for (int i = 0; i < 40; i++) random_access(peer, 1, random_bar(), 64);
  for (int i = 0; i < 60; i++) random_access(i % 2, $urandom_range(1), random_bar(), 256);
  wait_idle(40000);
  env.cfg[lost].credit_return_delay = 0;
endtask

task automatic test_link_down_host();
  link_cycle(SIDE_H);
endtask

task automatic test_link_down_enclave();
  link_cycle(SIDE_E);
endtask

// Reset in mid-traffic and an access in the first cycle after it
task automatic test_reset_traffic();
  setup_windows();
  set_noise(10, 70, 70);
  for (int round = 0; round < 3; round++) begin
    progress($sformatf("traffic before reset %0d", round));
    for (int i = 0; i < 60; i++) random_access(i % 2, $urandom_range(1), random_bar(), 256);
    wait_cycles(150 + 97 * round);
    // Offer the accesses in the first cycle after reset, and from round 1 on already while reset
    // is low, so that they wait through reset and the scrub for ready
    progress((round == 0) ? "reset, accesses offered in the first cycle after it" :
             "reset, accesses offered while it is low");
    for (int s = 0; s < 2; s++) env.cfg[s].offer_in_reset = (round > 0);
    @(negedge clk);
    rst_n = 1'b0;
    env.reset();
    wait_cycles(5);
    reg_read(SIDE_E, REG_ID);
    reg_read(SIDE_H, REG_CAPS);
    reg_write(SIDE_E, scratchpad_reg(0), 32'h5A5A_0000 + 32'(round));
    reg_write(SIDE_H, scratchpad_reg(1), 32'hA5A5_0000 + 32'(round));
    reg_read(SIDE_E, scratchpad_reg(0));
    reg_read(SIDE_H, scratchpad_reg(1));
    reg_read(SIDE_E, direct_ctrl_reg(SIDE_E, 0));
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < 2; s++) env.cfg[s].offer_in_reset = 0;
    wait_idle();
    setup_windows();
  end
  for (int i = 0; i < 60; i++) random_access(i % 2, $urandom_range(1), random_bar(), 256);
  wait_idle();
endtask

// From a random start state, every unprogrammed segment is refused
task automatic test_random_init();
  progress("enable both LUT windows with no segment programmed");
  set_lut(SIDE_E, LUT_LOG2);
  set_lut(SIDE_H, LUT_LOG2);
  reg_read(SIDE_E, REG_ID);
  wait_idle();
  for (int s = 1; s >= 0; s--) begin
    progress($sformatf("side %0d touches every segment", s));
    for (int n = 0; n < 64; n++) begin
      write_dw(s, 4, segment_address(n, 64'(n * 4)), 1, 4'hF, 4'h0);
      read_dw(s, 4, segment_address(n, 64'(n * 8)), 1, 4'hF, 4'h0);
    end
    wait_idle();
    for (int e = 0; e < 4; e++) reg_read(s, counter_reg(e));
    for (int n = 0; n < 64; n += 5) reg_read(SIDE_E, segment_reg(s, n, SEGMENT_CTRL));
    wait_idle();
  end
endtask

// Latency and idle beats of back-to-back 256-byte writes
task automatic test_perf();
  int count = 64;
  int idle;
  longint latency;
  longint worst = 0;
  longint total = 0;
  longint first_tx;
  longint last_tx;
  int rx_start;
  int tx_start;
  setup_windows();
  set_sizes(SIDE_E, SIZE_256, SIZE_512);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  for (int t = 0; t < 6; t++) env.cfg[SIDE_H].infinite[t] = 1;
  set_noise(0, 100, 100);
  wait_idle();
  rx_start = u_ctl_e.rx_sop_cycle.size();
  tx_start = u_ctl_h.tx_first_beat_cycle.size();
  progress($sformatf("%0d back-to-back 256-byte writes from E to H", count));
  for (int i = 0; i < count; i++)
    write_dw(SIDE_E, 1, window_address(1, 64'h4_0000 + 64'(i * 256)), 64, 4'hF, 4'hF);
  wait_idle();
  for (int i = 0; i < count; i++) begin
    latency = u_ctl_h.tx_first_beat_cycle[tx_start+i] - u_ctl_e.rx_sop_cycle[rx_start+i];
    total += latency;
    if (latency > worst) worst = latency;
  end
  first_tx = u_ctl_h.tx_first_beat_cycle[tx_start];
  last_tx = u_ctl_h.tx_eop_cycle[tx_start+count-1];
  idle = int'(last_tx - first_tx + 1) - count * 17;
  $display("%s: first beat latency worst %0d cycles, mean %0.1f cycles (target 12)", test_name,
           worst, real'(total) / count);
  $display("%s: %0d TX beats in %0d cycles, %0d idle cycles between writes (target 0)", test_name,
           count * 17, last_tx - first_tx + 1, idle);
  env.scoreboard.check(worst <= 12, $sformatf("first beat latency %0d over 12 cycles", worst));
  env.scoreboard.check(idle == 0, $sformatf("%0d idle cycles in back-to-back writes", idle));
endtask

// Reads after writes and interrupts after writes keep their order
task automatic test_ordering();
  setup_windows();
  set_noise(0, 30, 100);
  reg_write(SIDE_H, REG_DOORBELL_MASK, 32'h0);
  reg_write(SIDE_E, REG_DOORBELL_MASK, 32'h0);
  wait_idle();
  for (int round = 0; round < 10; round++) begin
    int s = round % 2;
    bit [63:0] offset = 64'h6_0000 + 64'(round * 512);
    progress($sformatf("side %0d writes, reads back and rings", s));
    for (int i = 0; i < 8; i++) access_bytes(s, 1, 1, window_address(1, offset + 64'(i * 64)), 64);
    access_bytes(s, 0, 1, window_address(1, offset), 512);
    reg_write(s, REG_DOORBELL_RING, 32'(1 << round));
    wait_cycles(40);
    reg_read(1 - s, REG_DOORBELL_STATUS);
    wait_idle();
  end
endtask

// Random mix of everything legal
task automatic test_random();
  setup_windows();
  set_noise(25, 60, 50);
  reg_write(SIDE_H, REG_DOORBELL_MASK, 32'h0);
  reg_write(SIDE_E, REG_DOORBELL_MASK, 32'h0);
  for (int round = 0; round < 4; round++) begin
    for (int s = 0; s < 2; s++)
    set_sizes(s, size_code_e'($urandom_range(2)), size_code_e'($urandom_range(5, 2)));
    for (int s = 0; s < 2; s++) env.cfg[s].rcb = $urandom_range(1) ? 64 : 128;
    progress($sformatf("round %0d", round));
    for (int i = 0; i < 150; i++) begin
      int side = $urandom_range(1);
      int pick = $urandom_range(99);
      if (pick < 50) random_access(side, 1, random_bar(), env.cfg[side].mps_bytes());
      else if (pick < 80) random_access(side, 0, random_bar(), 512);
      // Each side keeps to its own scratchpads, because cross-side order is free
      else if (pick < 88)
        reg_write(side, scratchpad_reg(8 * side + $urandom_range(7)), $urandom());
      else if (pick < 96) reg_read(side, scratchpad_reg(8 * side + $urandom_range(7)));
      else reg_write(side, REG_DOORBELL_RING, 32'(1 << $urandom_range(31)));
    end
    wait_idle(100000);
  end
endtask

// Back-to-back register reads on both sides followed by scratchpad writes from both sides
task automatic test_register_burst();
  for (int round = 0; round < 6; round++) begin
    skew_sides(round);
    progress($sformatf("burst %0d, side %0d late", round, skew_late));
    for (int s = 0; s < 2; s++) begin
      reg_read(s, REG_ID);
      reg_read(s, REG_ID);
    end
    wait_cycles(skew_stall);
    for (int i = 0; i < 8; i++) reg_write(i % 2, scratchpad_reg(i), 32'(i + 16 * round));

    // Reads of the other side may pass the writes
    for (int i = 0; i < 8; i++) begin
      reg_read(i % 2, scratchpad_reg(i));
      reg_read(1 - i % 2, scratchpad_reg(i));
    end
    wait_idle();
  end
  set_noise(0, 100, 100);
endtask

// Sum of one counter over both sides as the bridge returns it. The model allows either side to
// count completer errors and timeouts, so only the sum can show that they were counted.
task automatic counter_sum(event_e event_id, output longint sum);
  env.scoreboard.keep_register_values = 1;
  for (int s = 0; s < 2; s++) begin
    env.scoreboard.register_values[s].delete();
    env.scoreboard.register_requests[s].delete();
    reg_read(s, counter_reg(event_id));
  end
  wait_idle();
  env.scoreboard.keep_register_values = 0;
  sum = 0;
  for (int s = 0; s < 2; s++) begin
    env.scoreboard.check(env.scoreboard.register_values[s].size() == 1, $sformatf(
                         "side %0d counter %0d read returned no value", s, event_id));
    if (env.scoreboard.register_values[s].size() > 0)
      sum += longint'(env.scoreboard.register_values[s][0]);
  end
  progress($sformatf("counter %0d reads %0d on side E and %0d on side H", event_id,
                     env.scoreboard.register_values[SIDE_E].size() > 0 ?
                     env.scoreboard.register_values[SIDE_E][0] : 0,
                     env.scoreboard.register_values[SIDE_H].size() > 0 ?
                     env.scoreboard.register_values[SIDE_H][0] : 0));
endtask

// Completer errors, poisoned completions and completion timeout
task automatic test_read_errors();
  longint errors_before;
  longint errors_after;
  longint timeouts_before;
  longint timeouts_after;
  int completer_errors;
  setup_windows();
  set_noise(10, 80, 100);

  // A max read request size of 4 KiB on both sides, so that the reads of 1 KiB are forwarded as
  // four sub-requests each and not refused as malformed
  for (int s = 0; s < 2; s++) set_sizes(s, SIZE_256, SIZE_4096);
  counter_sum(EVENT_CPL_ERROR, errors_before);
  completer_errors = env.model.completer_errors;
  for (int s = 0; s < 2; s++) begin
    int egress = 1 - s;
    bit [63:0] base = (s == SIDE_E) ? 64'h0000_0000_4000_0000 : 64'h0000_0000_2000_0000;
    bit [2:0] statuses[2] = '{3'(CPL_UR), 3'(CPL_CA)};
    foreach (statuses[k]) begin
      progress($sformatf("side %0d reads answered with status %0d", s, statuses[k]));
      env.cfg[egress].error_base   = base + 64'h9_0000;
      env.cfg[egress].error_limit  = base + 64'hA_0000;
      env.cfg[egress].error_status = statuses[k];
      env.cfg[egress].error_poison = 0;
      env.cfg[egress].error_silent = 0;
      access_bytes(s, 0, 1, window_address(1, 64'h9_0000), 64);
      access_bytes(s, 0, 1, window_address(1, 64'h9_0100), 1024);
      access_bytes(s, 0, 1, window_address(1, 64'h8_0000), 128);
      wait_idle();
    end
    progress($sformatf("side %0d reads with poisoned completions", s));
    env.cfg[egress].error_status = 3'(CPL_SC);
    env.cfg[egress].error_poison = 1;
    access_bytes(s, 0, 1, window_address(1, 64'h9_0200), 256);
    access_bytes(s, 0, 1, window_address(1, 64'h8_0200), 256);
    wait_idle();
    env.cfg[egress].error_poison = 0;
    env.cfg[egress].error_base   = '1;
    env.cfg[egress].error_limit  = '0;
    reg_read(egress, counter_reg(EVENT_CPL_ERROR));
    reg_read(s, counter_reg(EVENT_UNEXPECTED_CPL));
    wait_idle();
  end

  // Every completion with UR or CA that matched a sub-request is counted once, on one side
  counter_sum(EVENT_CPL_ERROR, errors_after);
  progress($sformatf("CPL_ERROR of both sides rose by %0d for %0d completions with UR or CA",
                     errors_after - errors_before, env.model.completer_errors - completer_errors));
  env.scoreboard.check(errors_after - errors_before == longint'(
                       env.model.completer_errors - completer_errors), $sformatf(
                       "CPL_ERROR of both sides rose by %0d for %0d completions with UR or CA",
                       errors_after - errors_before, env.model.completer_errors - completer_errors));

  // A silent completer ends each read with one Completer Abort after the timeout
  progress("completion timeout");
  counter_sum(EVENT_CPL_TIMEOUT, timeouts_before);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd2);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50);
  reg_read(SIDE_E, REG_CPL_TIMEOUT);
  wait_idle();
  for (int s = 0; s < 2; s++) begin
    int egress = 1 - s;
    bit [63:0] base = (s == SIDE_E) ? 64'h0000_0000_4000_0000 : 64'h0000_0000_2000_0000;
    env.cfg[egress].error_base = base + 64'hB_0000;
    env.cfg[egress].error_limit = base + 64'hC_0000;
    env.cfg[egress].error_silent = 1;
    env.model.expect_timeouts = 1;
    access_bytes(s, 0, 1, window_address(1, 64'hB_0000), 512);
    access_bytes(s, 0, 1, window_address(1, 64'h8_0400), 64);
    wait_idle();
    env.cfg[egress].error_silent = 0;
    env.cfg[egress].error_base = '1;
    env.cfg[egress].error_limit = '0;
    env.model.expect_timeouts = 0;
  end
  counter_sum(EVENT_CPL_TIMEOUT, timeouts_after);
  progress($sformatf("CPL_TIMEOUT of both sides rose by %0d", timeouts_after - timeouts_before));
  env.scoreboard.check(timeouts_after - timeouts_before >= 2, $sformatf(
                       "CPL_TIMEOUT of both sides rose by %0d for 2 reads that timed out",
                       timeouts_after - timeouts_before));
  for (int s = 0; s < 2; s++) access_bytes(s, 0, 1, window_address(1, 64'hB_0000), 512);
  wait_idle();
endtask

// Interrupts on side H whose MSI-X writes share the host's posted credits
task automatic test_irq_credits();
  int rings = 320;
  int start;
  setup_windows(0);
  env.cfg[SIDE_H].window[0] = 32;
  env.cfg[SIDE_H].irq_own_credit = 1;
  env.cfg[SIDE_H].credit_return_delay = 200;
  set_noise(10, 70, 70);
  reg_write(SIDE_H, REG_VECTOR_DOORBELL, 32'd5);
  reg_write(SIDE_H, REG_DOORBELL_MASK, 32'h0);
  reg_read(SIDE_H, REG_DOORBELL_MASK);
  wait_idle();
  start = env.scoreboard.irq_seen[SIDE_H];
  progress($sformatf("%0d doorbells from E with writes toward H", rings));
  for (int i = 0; i < rings; i++) begin
    int seen = env.scoreboard.irq_seen[SIDE_H];
    int waited = 0;
    reg_write(SIDE_E, REG_DOORBELL_RING, 32'h1 << (i % 32));
    for (int k = 0; k < 6; k++) random_access(SIDE_E, 1, random_bar(), 128);

    // Wait for this doorbell's interrupt so that no two events merge
    while (env.scoreboard.irq_seen[SIDE_H] == seen && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    env.scoreboard.check(waited < 4000, $sformatf("no interrupt for doorbell %0d", i));

    // Clear every status bit once all 32 are set, so that each ring sets a bit again
    if (i % 32 == 31) begin
      reg_write(SIDE_H, REG_DOORBELL_STATUS, 32'hFFFF_FFFF);
      reg_read(SIDE_H, REG_DOORBELL_STATUS);
      wait_idle();
      progress($sformatf("%0d interrupts taken on side H", env.scoreboard.irq_seen[SIDE_H] - start
               ));
    end
  end
  wait_idle();
  env.scoreboard.check(env.scoreboard.irq_seen[SIDE_H] - start >= 300, $sformatf(
                       "%0d interrupts taken on side H, expected at least 300",
                       env.scoreboard.irq_seen[SIDE_H] - start
                       ));

  progress("posted writes toward H after the interrupts");
  for (int i = 0; i < 64; i++) random_access(SIDE_E, 1, random_bar(), 256);
  wait_idle(40000);
  env.scoreboard.check(env.scoreboard.posted[SIDE_H].size() == 0, $sformatf(
                       "%0d posted writes toward H still waiting after the interrupts",
                       env.scoreboard.posted[SIDE_H].size()
                       ));
  progress($sformatf("smallest PH margin at a write toward H was %0d", env.cfg[SIDE_H].ph_margin_min
           ));
endtask

// Take one side's link down while every read tag toward it is held
task automatic tag_link_cycle(int lost);
  int requester = 1 - lost;
  bit [63:0] base = 64'h4_0000;
  int errors_before;
  int waited;
  int released;
  gva_tb_read target;
  gva_tb_sub parts[$];
  setup_windows();
  set_noise(10, 80, 100);
  set_sizes(requester, SIZE_256, SIZE_4096);
  set_sizes(lost, SIZE_256, SIZE_512);
  env.cfg[lost].rcb = 64;
  env.cfg[lost].hold_completions = 1;
  errors_before = env.scoreboard.read_errors[requester];

  // Issue eight 4 KiB reads, which need 64 sub-requests
  progress($sformatf("side %0d issues eight 4 KiB reads toward side %0d", requester, lost));
  for (int i = 0; i < 8; i++)
    access_bytes(requester, 0, 1, window_address(1, base + 64'(i * 4096)), 4096);
  waited = 0;
  while (env.scoreboard.subs[lost].size() < 32 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(200);
  env.scoreboard.check(env.scoreboard.subs[lost].size() == 32, $sformatf(
                       "%0d sub-requests outstanding toward side %0d, expected all 32 tags",
                       env.scoreboard.subs[lost].size(),
                       lost
                       ));

  // Return half of the first read, ending inside two of its sub-requests
  target = env.scoreboard.subs[lost][0].read;
  foreach (env.scoreboard.subs[lost][i])
    if (env.scoreboard.subs[lost][i].read == target) parts.push_back(env.scoreboard.subs[lost][i]);
  parts.sort(p) with (p.offset);
  released = 0;
  for (int i = 0; i < parts.size() && released < 2048; i++) begin
    int cap = (i < 3) ? 512 : 256;
    if (cap > 2048 - released) cap = 2048 - released;
    released += env.release_held(lost, parts[i].tag, cap);
  end
  env.scoreboard.check(
      released == 2048, $sformatf(
      "side %0d returned %0d bytes of the 4 KiB read, expected 2048", lost, released));
  progress($sformatf("%0d bytes of a 4 KiB read returned by side %0d", released, lost));
  waited = 0;
  while ((env.cfg[lost].completions.size() > 0 || env.rx_busy[lost] != 0) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(300);

  // Link down with every tag in use
  progress($sformatf("side %0d link down", lost));
  env.cfg[lost].requests.delete();
  while (env.rx_busy[lost] != 0) @(posedge clk);
  env.set_link(lost, 0);
  wait_idle(40000);
  env.scoreboard.check(env.scoreboard.read_errors[requester] - errors_before == 8, $sformatf(
                       "%0d of 8 reads ended with an error completion after side %0d went down",
                       env.scoreboard.read_errors[requester] - errors_before,
                       lost
                       ));
  reg_read(requester, REG_LINK_STATUS);
  wait_idle();

  // Link up, and reads work again
  progress($sformatf("side %0d link up", lost));
  env.cfg[lost].hold_completions = 0;
  env.set_link(lost, 1);
  wait_cycles(50);
  errors_before = env.scoreboard.read_errors[requester];
  for (int i = 0; i < 8; i++)
    access_bytes(requester, 0, 1, window_address(1, base + 64'(i * 4096)), 4096);
  for (int i = 0; i < 20; i++) random_access(requester, 0, random_bar(), 512);
  wait_idle(60000);
  env.scoreboard.check(
      env.scoreboard.read_errors[requester] == errors_before, $sformatf(
      "side %0d reads ended with an error after side %0d came back", requester, lost));
endtask

task automatic test_link_down_tags();
  tag_link_cycle(SIDE_H);
  tag_link_cycle(SIDE_E);
endtask

// A completion that arrives after its read timed out is dropped
task automatic test_late_completion();
  setup_windows();
  set_noise(10, 80, 100);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd2);
  for (int s = 0; s < 2; s++) begin
    int egress = 1 - s;
    bit [63:0] base = (s == SIDE_E) ? 64'h0000_0000_4000_0000 : 64'h0000_0000_2000_0000;
    bit [7:0] tag;
    int errors_before = env.scoreboard.read_errors[s];
    int unexpected_before = int'(env.model.counter[egress][EVENT_UNEXPECTED_CPL]);
    int uses_before;
    int reused;
    bit seen;

    // Hold the completion until the read has timed out
    progress($sformatf("side %0d read times out", s));
    reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50);
    reg_read(SIDE_E, REG_CPL_TIMEOUT);
    wait_idle();
    env.cfg[egress].error_base = base + 64'hB_0000;
    env.cfg[egress].error_limit = base + 64'hC_0000;
    env.cfg[egress].hold_completions = 1;
    env.model.expect_timeouts = 1;
    access_bytes(s, 0, 1, window_address(1, 64'hB_0000), 64);
    seen = 0;
    for (int i = 0; i < 2000 && !seen; i++) begin
      @(posedge clk);
      seen = env.scoreboard.subs[egress].size() > 0;
    end
    env.scoreboard.check(seen, $sformatf("side %0d sub-request of the timed-out read", egress));
    if (!seen) continue;
    tag = env.scoreboard.subs[egress][0].tag;
    uses_before = env.scoreboard.tag_uses[egress][tag[4:0]];
    seen = 0;
    for (int i = 0; i < 2000 && !seen; i++) begin
      @(posedge clk);
      seen = env.scoreboard.read_errors[s] != errors_before;
    end
    env.scoreboard.check(seen && env.cfg[egress].held.size() == 1, $sformatf(
                         "side %0d timed-out read ended with one Completer Abort", s));
    env.cfg[egress].hold_completions = 0;
    env.cfg[egress].error_base = '1;
    env.cfg[egress].error_limit = '0;
    env.model.expect_timeouts = 0;

    // Lengthen the timeout so that queued completions of the normal reads cannot expire
    reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd2000);
    reg_read(SIDE_E, REG_CPL_TIMEOUT);

    // Send the late completion while normal reads use the tags
    progress($sformatf("side %0d late completion for tag %02h among new reads", egress, tag));
    for (int i = 0; i < 40; i++)
    access_bytes(s, 0, 1, window_address(1, 64'h8_0000 + 64'(i * 520)), 64 * (1 + i % 8));
    wait_cycles(150);
    void'(env.release_held(egress, tag, 4096));
    for (int i = 40; i < 200; i++)
    access_bytes(s, 0, 1, window_address(1, 64'h8_0000 + 64'(i * 520)), 64 * (1 + i % 8));
    wait_idle(80000);
    reused = env.scoreboard.tag_uses[egress][tag[4:0]] - uses_before;
    env.scoreboard.check(reused >= 2, $sformatf(
                         "side %0d tag index %0d used %0d times after the timeout, expected 2 or more",
                         egress,
                         tag[4:0],
                         reused
                         ));
    env.scoreboard.check(
        int'(env.model.counter[egress][EVENT_UNEXPECTED_CPL]) == unexpected_before + 1, $sformatf(
        "side %0d late completion not taken as unexpected by the model", egress));
    env.scoreboard.check(env.scoreboard.read_errors[s] == errors_before + 1, $sformatf(
                         "side %0d reads after the timeout ended with an error", s));
    progress($sformatf("tag index %0d reused %0d times", tag[4:0], reused));
    reg_read(egress, counter_reg(EVENT_UNEXPECTED_CPL));
    wait_idle();
  end
endtask

// A read from the host waits for the last piece of a split write ahead of it
task automatic test_model_split_order();
  bit [63:0] offsets[2] = '{64'h5_0000, 64'h5_1040};
  setup_windows();
  set_sizes(SIDE_E, SIZE_128, SIZE_512);
  foreach (offsets[k]) begin
    int pieces = (offsets[k][6:0] == 0) ? 2 : 3;
    int waited = 0;
    progress($sformatf("enclave posted credits for one piece, write at %h", offsets[k]));
    env.cfg[SIDE_E].window[0] = 1;
    wait_cycles(100);
    env.cfg[SIDE_E].withhold[0] = 1;
    access_bytes(SIDE_H, 1, 1, window_address(1, offsets[k]), 256);
    access_bytes(SIDE_H, 0, 1, window_address(1, offsets[k]), 256);
    while (env.scoreboard.posted[SIDE_E].size() != pieces - 1 && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(1000);
    env.scoreboard.check(env.scoreboard.posted[SIDE_E].size() == pieces - 1, $sformatf(
                         "%0d of %0d pieces still held, expected %0d",
                         env.scoreboard.posted[SIDE_E].size(),
                         pieces,
                         pieces - 1
                         ));
    env.scoreboard.check(env.scoreboard.subs[SIDE_E].size() == 0,
                         "read left E TX ahead of the last piece of the write");

    // Return the credits, and the read must follow the last piece
    env.cfg[SIDE_E].withhold[0] = 0;
    env.cfg[SIDE_E].window[0]   = 16;
    wait_idle();
  end
endtask

// The host link goes down while an enclave read waits for its completion
task automatic test_model_link_down_ca();
  int errors_before;
  int waited = 0;
  setup_windows();
  env.cfg[SIDE_H].hold_completions = 1;
  errors_before = env.scoreboard.read_errors[SIDE_E];
  progress("enclave read toward a silent host");
  access_bytes(SIDE_E, 0, 1, window_address(1, 64'h3_0000), 256);
  while (env.scoreboard.subs[SIDE_H].size() == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  env.scoreboard.check(env.scoreboard.subs[SIDE_H].size() > 0, "sub-request on H TX");
  wait_cycles(20);
  progress("host link down");
  env.set_link(SIDE_H, 0);
  wait_idle();
  env.scoreboard.check(env.scoreboard.read_errors[SIDE_E] == errors_before + 1, $sformatf(
                       "enclave read ended with %0d error completions, expected one Completer Abort",
                       env.scoreboard.read_errors[SIDE_E] - errors_before
                       ));
  wait_cycles(2000);
  progress("host link up");
  env.cfg[SIDE_H].hold_completions = 0;
  env.set_link(SIDE_H, 1);
  wait_cycles(50);
  access_bytes(SIDE_E, 0, 1, window_address(1, 64'h3_0000), 256);
  wait_idle();
endtask

// Read throughput with a 1 us memory round trip
localparam int READ_PERF_ROUND_TRIP = 533;
localparam int READ_PERF_READS = 160;
localparam int READ_PERF_WARM_UP = 4000;
localparam int READ_PERF_WINDOW = 32768;
localparam real READ_PERF_TARGET = 63.0;

// Completion payload taken from the TX of one side, with the cycle of each eop
bit read_perf_stop;
longint read_perf_eop_cycles[$];
int read_perf_eop_bytes[$];

task automatic watch_completions(int side);
  bit in_completion = 0;
  int bytes = 0;
  while (!read_perf_stop) begin
    @(posedge clk);
    if (side == SIDE_E ? (brg_ectl_tx_valid && ectl_brg_tx_ready) :
        (brg_hctl_tx_valid && hctl_brg_tx_ready)) begin
      gva_beat_t beat = (side == SIDE_E) ? brg_ectl_tx_beat : brg_hctl_tx_beat;
      if (beat.sop) begin
        in_completion = beat.data[31:24] == FMT_TYPE_CPLD;
        bytes = 4 * ((beat.data[9:0] == 0) ? 1024 : int'(beat.data[9:0])) - int'(beat.data[65:64]);
      end
      if (beat.eop && in_completion && !beat.nullify) begin
        read_perf_eop_cycles.push_back(cycle);
        read_perf_eop_bytes.push_back(bytes);
      end
    end
  end
endtask

task automatic read_perf_direction(int requester, string direction);
  int egress = 1 - requester;
  longint window_start;
  longint window_end;
  longint window_bytes = 0;
  real gbps;

  // Size each completion to its whole 256-byte sub-request, and time its last beat
  set_sizes(requester, SIZE_512, SIZE_4096);
  set_sizes(egress, SIZE_512, SIZE_4096);
  env.cfg[egress].rcb = MAX_READ_BYTES;
  env.cfg[egress].completion_delay_min = READ_PERF_ROUND_TRIP - 17;
  env.cfg[egress].completion_delay_max = READ_PERF_ROUND_TRIP - 17;
  env.cfg[requester].infinite[4] = 1;
  env.cfg[requester].infinite[5] = 1;
  wait_idle();

  progress($sformatf("%s: %0d reads of 4 KiB from side %0d", direction, READ_PERF_READS,
           requester));
  read_perf_stop = 0;
  read_perf_eop_cycles.delete();
  read_perf_eop_bytes.delete();
  fork
    watch_completions(requester);
  join_none
  for (int i = 0; i < READ_PERF_READS; i++)
    access_bytes(requester, 0, 2, window_address(2, 64'h20_0000 + 64'(i) * 4096), 4096);
  wait_idle(400000);
  read_perf_stop = 1;
  @(posedge clk);

  // Count the payload whose last beat left inside the window
  if (read_perf_eop_cycles.size() == 0) begin
    env.scoreboard.check(0, $sformatf("read_perf: no %s completion seen", direction));
    return;
  end
  window_start = read_perf_eop_cycles[0] + READ_PERF_WARM_UP;
  window_end = window_start + READ_PERF_WINDOW;
  env.scoreboard.check(read_perf_eop_cycles[$] >= window_end, $sformatf(
                       "read_perf: %s completions ended at cycle %0d, before the window end %0d",
                       direction,
                       read_perf_eop_cycles[$],
                       window_end
                       ));
  foreach (read_perf_eop_cycles[i])
    if (read_perf_eop_cycles[i] >= window_start && read_perf_eop_cycles[i] < window_end)
      window_bytes += read_perf_eop_bytes[i];
  gbps = real'(window_bytes) * 8.0 * 0.533 / real'(READ_PERF_WINDOW);
  $display("read_perf: %s %0.2f Gb/s", direction, gbps);
  progress($sformatf("%s: %0d bytes in %0d cycles from cycle %0d", direction, window_bytes,
           READ_PERF_WINDOW, window_start));
  env.scoreboard.check(gbps >= READ_PERF_TARGET, $sformatf(
                       "read_perf: %s %0.2f Gb/s below %0.1f Gb/s",
                       direction,
                       gbps,
                       READ_PERF_TARGET
                       ));
  env.cfg[egress].rcb = 64;
  env.cfg[egress].completion_delay_min = 4;
  env.cfg[egress].completion_delay_max = 30;
endtask

task automatic test_read_perf();
  setup_windows(0);
  set_noise(0, 100, 100);
  read_perf_direction(SIDE_E, "outbound");
  read_perf_direction(SIDE_H, "inbound");
endtask

task automatic run_test(string name);
  case (name)
    "register_burst": test_register_burst();
    "smoke": test_smoke();
    "plain_writes": test_plain_writes();
    "xlate_edges": test_xlate_edges();
    "requester_filter": test_requester_filter();
    "malformed": test_malformed();
    "poisoned": test_poisoned();
    "mps_split": test_mps_split();
    "reads": test_reads();
    "registers": test_registers();
    "collisions": test_collisions();
    "credits": test_credits();
    "read_errors": test_read_errors();
    "link_down_host": test_link_down_host();
    "link_down_enclave": test_link_down_enclave();
    "reset_traffic": test_reset_traffic();
    "random_init": test_random_init();
    "perf": test_perf();
    "ordering": test_ordering();
    "random": test_random();
    "irq_credits": test_irq_credits();
    "link_down_tags": test_link_down_tags();
    "late_completion": test_late_completion();
    "model_split_order": test_model_split_order();
    "model_link_down_ca": test_model_link_down_ca();
    "read_perf": test_read_perf();
    default: begin
      if (sealed_test_known(name)) begin
        run_sealed_test(name);
      end else if (sealed_read_test_known(name)) begin
        run_sealed_read_test(name);
      end else begin
        $display("unknown test %s", name);
        $fatal(1, "unknown test");
      end
    end
  endcase
endtask
