module hw_error_cover (
    input wire       clk,
    input wire       rst_n,
    input wire       err_valid,
    input wire [7:0] err_code
);

  `include "hw_err.vh"

  // every code the release can raise, counted over every unit that reports it
  cover_error_desc_codec :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DESC_CODEC));
  cover_error_desc_chunk_limit :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DESC_CHUNK_LIMIT));
  cover_error_desc_mode :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DESC_MODE));
  cover_error_desc_operator :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DESC_OPERATOR));
  cover_error_desc_window :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DESC_WINDOW));
  cover_error_chunk_over_limit :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_CHUNK_OVER_LIMIT));
  cover_error_chunk_past_end :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_CHUNK_PAST_END));
  cover_error_chunk_no_inflate :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_CHUNK_NO_INFLATE));
  cover_error_inf_block_type :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_BLOCK_TYPE));
  cover_error_inf_stored_len :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_STORED_LEN));
  cover_error_inf_symbol_count :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_SYMBOL_COUNT));
  cover_error_inf_clen_code :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_CLEN_CODE));
  cover_error_inf_litlen_code :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_LITLEN_CODE));
  cover_error_inf_dist_code :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_DIST_CODE));
  cover_error_inf_repeat_first :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_REPEAT_FIRST));
  cover_error_inf_repeat_past :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_REPEAT_PAST));
  cover_error_inf_no_eob :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_NO_EOB));
  cover_error_inf_litlen_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_LITLEN_SYMBOL));
  cover_error_inf_dist_symbol :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_DIST_SYMBOL));
  cover_error_inf_dist_far :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_DIST_FAR));
  cover_error_inf_over_limit :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_OVER_LIMIT));
  cover_error_inf_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_TRUNCATED));
  cover_error_inf_trailing :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_INF_TRAILING));
  cover_error_stg_ecc :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_STG_ECC));
  cover_error_hdr_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_HDR_TRUNCATED));
  cover_error_hdr_varint :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_HDR_VARINT));
  cover_error_hdr_pb_width :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_HDR_PB_WIDTH));
  cover_error_hdr_pb_index :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_HDR_PB_INDEX));
  cover_error_hdr_pb_filler :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_HDR_PB_FILLER));
  cover_error_dec_width :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DEC_WIDTH));
  cover_error_dec_count_over :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DEC_COUNT_OVER));
  cover_error_dec_count_short :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_DEC_COUNT_SHORT));
  cover_error_out_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_OUT_OVERFLOW));
  cover_error_bus_read :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_BUS_READ));
  cover_error_bus_write :
  cover property (@(posedge clk) disable iff (!rst_n) err_valid && (err_code == ERR_BUS_WRITE));

endmodule
