// Output unit types and CRC24A

package pbd_output_pkg;

  import pbd_pkg::*;

  localparam int REPORT_W = 8 * DESC_BYTES;
  localparam int PAYLOAD_WORD_W = 64;
  localparam int PAYLOAD_WORDS = 32;
  localparam int PAYLOAD_WORD_INDEX_W = $clog2(PAYLOAD_WORDS);
  // Lint of the scheduler alone sees these unused, so they are waived here
  /* verilator lint_off UNUSEDPARAM */
  localparam int PAYLOAD_ADDR_W = PAYBUF_W + PAYLOAD_WORD_INDEX_W;
  localparam int GEARBOX_W = PAYLOAD_WORD_W + LANES;
  localparam int FILL_W = $clog2(GEARBOX_W + 1);
  /* verilator lint_on UNUSEDPARAM */

  // CRC24A generator of NR without the x^24 term
  localparam logic [CRC_W-1:0] CRC24A_POLY = 24'h864CFB;

  // Decoded burst from the hard-decision intake
  typedef struct packed {
    ctx_t ctx;
    paybuf_t payload_buffer;
    logic [ITER_W-1:0] iterations;
    logic converged;
    logic crc_ok;
  } decoded_t;

  // Verdict of one burst, written into its context
  typedef struct packed {
    ctx_t ctx;
    status_e status;
    logic [ITER_W-1:0] iterations;
    paybuf_t payload_buffer;
    logic [31:0] latency;
  } verdict_t;

  // Report ready for the ring, with what the writer needs after the response
  typedef struct packed {
    logic [REPORT_W-1:0] data;
    logic has_ctx;
    ctx_t ctx;
    status_e status;
    logic [31:0] latency;
  } report_entry_t;

  // Payload packet for the streamer
  typedef struct packed {
    paybuf_t payload_buffer;
    carrier_t carrier;
    logic [15:0] tag;
    logic [15:0] seq_number;
    logic [KPRIME_W-1:0] payload_bits;
  } stream_job_t;

  // Report layout, byte 0 in bits 7:0
  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] payload_bytes;
    logic [31:0] latency;
    logic [31:0] timing_offset;
    logic [31:0] frequency_offset;
    logic [15:0] uw_metric;
    logic [15:0] esn0_db;
    logic [31:0] desc_index;
    logic [15:0] seq_number;
    logic [15:0] tag;
    logic [7:0]  iterations;
    logic [7:0]  carrier;
    logic [7:0]  status;
    logic [7:0]  desc_type;
  } report_t;

  // Advance CRC24A over one word, stream bit 0 first
  function automatic logic [CRC_W-1:0] crc24a_update(input logic [CRC_W-1:0] state,
                                                     input logic [PAYLOAD_WORD_W-1:0] word);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = state;
    for (int index = 0; index < PAYLOAD_WORD_W; index++) begin
      feedback = crc[CRC_W-1] ^ word[index];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CRC24A_POLY;
    end
    return crc;
  endfunction

  // Input bits of {word, state} that feed CRC bit bit_index after one word
  function automatic logic [PAYLOAD_WORD_W+CRC_W-1:0] crc24a_mask(input logic [$clog2(CRC_W
)-1:0] bit_index);
    logic [PAYLOAD_WORD_W+CRC_W-1:0] mask;
    logic [PAYLOAD_WORD_W+CRC_W-1:0] unit;
    logic [CRC_W-1:0] result;
    for (int input_index = 0; input_index < PAYLOAD_WORD_W + CRC_W; input_index++) begin
      unit = '0;
      unit[input_index] = 1'b1;
      result = crc24a_update(unit[CRC_W-1:0], unit[PAYLOAD_WORD_W+CRC_W-1:CRC_W]);
      mask[input_index] = result[bit_index];
    end
    return mask;
  endfunction

endpackage
