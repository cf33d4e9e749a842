// Shadow of one watched RAM word against host writes, scrubs and upsets
//
// The owner tells us which op its access register holds and whether a read at
// the pins is a lookup. The shadow is the word of the last host write, or the
// zero word of the memory clear. The stored word must stay within one flipped
// bit of it, so SECDED corrects every read to the host data. A scrub may write
// back only the shadow's data, never after a host write of the word since its
// read. Written words are checked on their data bits only. A unit loads the
// check field with its data from one encoder into one register, and comparing
// encoder outputs in the proof made every bounded step twice as long as the
// last.
module cla_scrub_word_fv
  import cla_ecc_pkg::*;
#(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned ADDR_W = 2,
    localparam int unsigned WORD_W = ecc_word_w(DATA_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic [ADDR_W-1:0] i_watch,
    // RAM pins and the stand-in's own word
    input  logic              i_cs,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [WORD_W-1:0] i_wdata,
    input  logic [WORD_W-1:0] i_rdata,
    input  logic [WORD_W-1:0] i_stored,
    input  logic              i_upset_held,
    input  logic              i_lookup,
    // Op held by the access register, when it names the watched word
    input  logic              i_host_write,
    input  logic [DATA_W-1:0] i_host_data,
    input  logic              i_scrub,
    input  logic              i_read,
    input  logic              i_offer_write,
    input  logic              i_ret_valid,
    input  logic              i_ret_cancelled,
    // Shadow at the read of the last cycle, and at the op's own read
    output logic              o_read_known,
    output logic [WORD_W-1:0] o_read_word,
    output logic              o_access_known,
    output logic [WORD_W-1:0] o_access_word
);

  // Zero, or a single bit
  function automatic logic near(input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b);
    logic [WORD_W-1:0] delta;
    logic seen;
    logic near_ok;
    delta = a ^ b;
    seen = 1'b0;
    near_ok = 1'b1;
    for (int i = 0; i < $bits(delta); i++) begin
      if (delta[i] && seen) near_ok = 1'b0;
      seen = seen || delta[i];
    end
    return near_ok;
  endfunction

  logic write;
  logic read;
  logic access_read;
  logic host_lands;
  logic writeback;

  assign write = i_cs && i_we && i_addr == i_watch;
  assign read = i_cs && !i_we && i_addr == i_watch;
  assign access_read = read && !i_lookup && (i_read || i_scrub);
  assign host_lands = write && !i_clear && i_host_write;
  assign writeback = write && !i_clear && i_scrub;

  // Shadow
  logic              known_r;
  logic [WORD_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
    end else if (write) begin
      known_r <= 1'b1;
      word_r  <= i_wdata;
    end
  end

  // Reads of the last cycle
  logic              read_known_r;
  logic [WORD_W-1:0] read_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_known_r <= 1'b0;
    else read_known_r <= read && known_r;
    read_word_r <= word_r;
  end

  assign o_read_known = read_known_r;
  assign o_read_word  = read_word_r;

  // Access read of the held op, and host writes since a scrub's read
  logic              access_seen_r;
  logic              access_known_r;
  logic [WORD_W-1:0] access_word_r;
  logic              scrub_read_r;
  logic              host_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ret_valid) begin
      access_seen_r  <= 1'b0;
      access_known_r <= 1'b0;
      scrub_read_r   <= 1'b0;
      host_since_r   <= 1'b0;
    end else begin
      if (access_read) begin
        access_seen_r  <= 1'b1;
        access_known_r <= known_r;
        access_word_r  <= word_r;
      end
      if (access_read && i_scrub) scrub_read_r <= 1'b1;
      if (scrub_read_r && host_lands) host_since_r <= 1'b1;
    end
  end

  assign o_access_known = access_known_r;
  assign o_access_word  = access_word_r;

  // A host write of the word offered between the scrub's read and its
  // write-back, which cla_gen would hold in its queue
  logic offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ret_valid) offered_r <= 1'b0;
    else if (scrub_read_r && i_offer_write) offered_r <= 1'b1;
  end

  // Assertions
`ifdef FORMAL
  // The stored word is the shadow, with the one upset since the last write
  f_stored :
  assert property (@(posedge i_clk) !i_rst_n || !known_r || (i_upset_held ? near(
      i_stored, word_r
  ) : i_stored == word_r));

  // Every write of the word after the clear belongs to the op that names it
  f_write_source :
  assert property (@(posedge i_clk) !i_rst_n || !write || i_clear || i_host_write ||
      (i_scrub && scrub_read_r));

  f_clear_word :
  assert property (@(posedge i_clk) !i_rst_n || !write || !i_clear || i_wdata == '0);

  f_host_word :
  assert property (@(posedge i_clk) !i_rst_n || !host_lands || i_wdata[DATA_W-1:0] == i_host_data);

  // A write-back puts back the shadow's data
  f_scrub_word :
  assert property (@(posedge i_clk) !i_rst_n || !writeback || !known_r ||
      i_wdata[DATA_W-1:0] == word_r[DATA_W-1:0]);

  f_scrub_late :
  assert property (@(posedge i_clk) !i_rst_n || !writeback || !host_since_r);

  f_read :
  assert property (@(posedge i_clk) !i_rst_n || !read_known_r || near(i_rdata, read_word_r));

  // A readback of the word returns after reading it, and is not cancelled
  f_return :
  assert property (@(posedge i_clk) !i_rst_n || !(i_ret_valid && i_read) ||
      (access_seen_r && !i_ret_cancelled));

  c_race :
  cover property (@(posedge i_clk) i_rst_n && writeback && offered_r && known_r);
`else
  a_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) known_r |-> (i_upset_held ? near(
      i_stored, word_r
  ) : i_stored == word_r));

  a_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && !i_clear |-> i_host_write || (i_scrub && scrub_read_r));

  a_clear_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write && i_clear |-> i_wdata == '0);

  a_host_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_lands |-> i_wdata[DATA_W-1:0] == i_host_data);

  a_scrub_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writeback && known_r |-> i_wdata[DATA_W-1:0] == word_r[DATA_W-1:0]);

  a_scrub_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writeback |-> !host_since_r);

  a_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_known_r |-> near(
      i_rdata, read_word_r
  ));

  a_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_valid && i_read |-> access_seen_r && !i_ret_cancelled);
`endif

endmodule
