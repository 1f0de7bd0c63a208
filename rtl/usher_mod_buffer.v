// usher_mod data buffer: MAXLEN words from s_dat in a circular buffer behind usher_ram_1p,
// one read per request in the following cycle, flush on a configuration write.
module usher_mod_buffer #(
    parameter MAXLEN = 256
) (
    clk,
    rst,
    s_dat_valid,
    s_dat_ready,
    s_dat_data,
    flush,
    read_request,
    read_data,
    level
);

  // Each unit uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "usher_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Derived from the parameters by the formulas of the specification
  localparam WORD_IDX_W = (MAXLEN > 1) ? $clog2(MAXLEN) : 1;
  localparam LEN_W = WORD_IDX_W + 1;
  localparam BUF_DEPTH = 1 << WORD_IDX_W;

  input clk;
  input rst;
  input s_dat_valid;
  output s_dat_ready;
  input [WORD_W-1:0] s_dat_data;
  input flush;
  input read_request;
  output [WORD_W-1:0] read_data;
  output [LEN_W-1:0] level;

  localparam [LEN_W-1:0] LEVEL_LIMIT = MAXLEN[LEN_W-1:0];
  localparam [LEN_W-1:0] LEVEL_ONE = 1;
  localparam [WORD_IDX_W-1:0] POINTER_ONE = 1;

  reg s_dat_ready_reg;
  reg read_pending_reg;
  reg [WORD_IDX_W-1:0] write_pointer_reg;
  reg [WORD_IDX_W-1:0] read_pointer_reg;
  reg [LEN_W-1:0] level_reg;

  // s_dat_ready is low in every read cycle, so the single RAM port never sees a write
  // and a read together.
  wire write_now = s_dat_valid && s_dat_ready_reg;
  wire read_now = read_pending_reg;

  wire [LEN_W-1:0] level_next = flush ? {LEN_W{1'b0}} :
      write_now && !read_now ? level_reg + LEVEL_ONE :
      read_now && !write_now ? level_reg - LEVEL_ONE : level_reg;
  wire [WORD_IDX_W-1:0] write_pointer_next = flush ? {WORD_IDX_W{1'b0}} :
      write_now ? write_pointer_reg + POINTER_ONE : write_pointer_reg;
  wire [WORD_IDX_W-1:0] read_pointer_next = flush ? {WORD_IDX_W{1'b0}} :
      read_now ? read_pointer_reg + POINTER_ONE : read_pointer_reg;
  wire read_pending_next = read_request && !flush;
  wire s_dat_ready_next = (level_next < LEVEL_LIMIT) && !read_pending_next;

  // The control bank is clocked only when one of its values can change.
  wire control_load = rst || write_now || read_now || read_request || flush
      || (s_dat_ready_next != s_dat_ready_reg);
  wire control_clk;

  usher_clock_gate u_control_gate (
      .clk        (clk),
      .enable     (control_load),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (control_clk)
  );

  always @(posedge control_clk) begin
    if (rst) begin
      // Low after each edge with rst high; a word taken as rst rises is lost with the reset
      s_dat_ready_reg   <= 1'b0;
      read_pending_reg  <= 1'b0;
      write_pointer_reg <= {WORD_IDX_W{1'b0}};
      read_pointer_reg  <= {WORD_IDX_W{1'b0}};
      level_reg         <= {LEN_W{1'b0}};
    end else begin
      s_dat_ready_reg   <= s_dat_ready_next;
      read_pending_reg  <= read_pending_next;
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      level_reg         <= level_next;
    end
  end

  // The RAM is clocked only on an access, so a full or idle buffer costs no clock power.
  wire ram_access = write_now || read_now;
  wire ram_clk;

  usher_clock_gate u_ram_gate (
      .clk        (clk),
      .enable     (ram_access),
      .test_enable(GATE_TEST_OFF),
      .gated_clk  (ram_clk)
  );

  wire [WORD_IDX_W-1:0] ram_address = read_now ? read_pointer_reg : write_pointer_reg;

  usher_ram_1p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk         (ram_clk),
      .enable      (ram_access),
      .write_enable(write_now),
      .address     (ram_address),
      .write_data  (s_dat_data),
      .read_data   (read_data)
  );

  assign s_dat_ready = s_dat_ready_reg;
  assign level = level_reg;

endmodule
