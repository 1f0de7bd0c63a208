// Cover points of the test plan in the frame synchronizer (make coverage only): every
// transition and polarity flip of the frame-sync table, and the false-alignment rows.
// Bound by usher_bind_cover.sv into usher_demod (stage P8) and into the frame-sync unit
// bench, whose unit is combinational.
module usher_cover_frame_sync (
    input wire       clk,
    input wire       rst,
    input wire       fs_bit_valid,
    input wire [1:0] fs_state,
    input wire [1:0] fs_state_next,
    input wire       fs_polarity,
    input wire       fs_polarity_next,
    input wire [3:0] fs_miss_count_next,
    input wire       fs_frame_boundary,
    input wire       fs_check_match,
    input wire       fs_sync_seen,
    input wire [1:0] fs_suspect_count,
    input wire [1:0] fs_suspect_count_next
);

  `include "usher_defs.vh"

  localparam [1:0] SCAN = 2'd0;
  localparam [1:0] CHECK = 2'd1;
  localparam [1:0] VERIFY = 2'd2;
  localparam [1:0] LOCK = 2'd3;

  wire flip = fs_polarity_next != fs_polarity;
  // False alignment: a suspect frame at a LOCK boundary, and the one that ends the LOCK
  wire lock_boundary = fs_frame_boundary && fs_state == LOCK;
  wire suspect = lock_boundary && !fs_check_match && fs_sync_seen;
  wire false_exit = suspect && (fs_suspect_count + 1 == FALSE_LOCK_FRAMES);

  cp_fs_scan_to_check :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == SCAN && fs_state_next == CHECK && !flip);
  cp_fs_scan_to_check_inverted :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == SCAN && fs_state_next == CHECK && flip);
  cp_fs_check_to_verify :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == CHECK && fs_state_next == VERIFY);
  cp_fs_check_to_scan :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == CHECK && fs_state_next == SCAN);
  cp_fs_verify_to_lock :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == VERIFY && fs_state_next == LOCK);
  cp_fs_verify_to_scan :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == VERIFY && fs_state_next == SCAN);
  cp_fs_lock_hit :
  cover property (@(posedge clk) disable iff (rst)
      fs_frame_boundary && fs_state == LOCK && fs_state_next == LOCK && fs_miss_count_next == 0 &&
      !flip);
  cp_fs_lock_inverted_hit :
  cover property (@(posedge clk) disable iff (rst)
      fs_frame_boundary && fs_state == LOCK && fs_state_next == LOCK && flip);
  cp_fs_lock_miss :
  cover property (@(posedge clk) disable iff (rst)
      fs_frame_boundary && fs_state == LOCK && fs_state_next == LOCK && fs_miss_count_next != 0);
  // The MISS_LIMIT exit only: a LOCK left at the false-lock exit is the point below
  cp_fs_lock_to_scan :
  cover property (@(posedge clk) disable iff (rst)
      fs_bit_valid && fs_state == LOCK && fs_state_next == SCAN && !false_exit);
  cp_fs_lock_false_exit :
  cover property (@(posedge clk) disable iff (rst) false_exit && fs_state_next == SCAN);
  cp_fs_suspect_count_reset :
  cover property (@(posedge clk) disable iff (rst)
      lock_boundary && !suspect && fs_state_next == LOCK && fs_suspect_count != 0 &&
      fs_suspect_count_next == 0);
  cp_fs_suspect_at_0 :
  cover property (@(posedge clk) disable iff (rst)
      suspect && fs_suspect_count == 0 && fs_suspect_count_next == 1);
  cp_fs_suspect_at_1 :
  cover property (@(posedge clk) disable iff (rst)
      suspect && fs_suspect_count == 1 && fs_suspect_count_next == 2);
  cp_fs_suspect_at_2 :
  cover property (@(posedge clk) disable iff (rst)
      suspect && fs_suspect_count == 2 && fs_suspect_count_next == 3);

endmodule
