// Tracker to XTS unit: tweak generation and the whitened cipher passes
interface sme_xts_if;
  import sme_pkg::*;

  // Tweak request, answered with T, T*a, T*a^2, T*a^3
  logic         tw_valid;
  logic         tw_ready;
  sme_trk_idx_t tw_entry;
  sme_keyid_t   tw_keyid;
  sme_line_t    tw_line;
  logic         tw_rsp_valid;
  sme_trk_idx_t tw_rsp_entry;
  sme_data_t    tw_rsp_tweaks;
  // A tweak's lane grant, one cycle late; its result follows SME_AES_LAT cycles later
  logic         tw_grant;

  // Read line decryption, ahead of everything else in the data group
  logic         rd_valid;
  logic         rd_ready;
  sme_trk_idx_t rd_entry;
  sme_keyid_t   rd_keyid;
  sme_data_t    rd_data;
  sme_data_t    rd_tweaks;
  logic         rd_rsp_valid;
  sme_trk_idx_t rd_rsp_entry;
  sme_data_t    rd_rsp_data;
  // A read line's lane grant, one cycle late; its result follows SME_AES_LAT cycles later
  logic         rd_grant;

  // Write line encryption, last in the data group
  logic         wr_valid;
  logic         wr_ready;
  sme_trk_idx_t wr_entry;
  sme_keyid_t   wr_keyid;
  sme_data_t    wr_data;
  sme_data_t    wr_tweaks;
  logic         wr_rsp_valid;
  sme_trk_idx_t wr_rsp_entry;
  sme_data_t    wr_rsp_data;

  modport trk(
      output tw_valid,
      output tw_entry,
      output tw_keyid,
      output tw_line,
      input tw_ready,
      input tw_rsp_valid,
      input tw_rsp_entry,
      input tw_rsp_tweaks,
      input tw_grant,
      output rd_valid,
      output rd_entry,
      output rd_keyid,
      output rd_data,
      output rd_tweaks,
      input rd_ready,
      input rd_rsp_valid,
      input rd_rsp_entry,
      input rd_rsp_data,
      input rd_grant,
      output wr_valid,
      output wr_entry,
      output wr_keyid,
      output wr_data,
      output wr_tweaks,
      input wr_ready,
      input wr_rsp_valid,
      input wr_rsp_entry,
      input wr_rsp_data
  );
  modport xts(
      input tw_valid,
      input tw_entry,
      input tw_keyid,
      input tw_line,
      output tw_ready,
      output tw_rsp_valid,
      output tw_rsp_entry,
      output tw_rsp_tweaks,
      output tw_grant,
      input rd_valid,
      input rd_entry,
      input rd_keyid,
      input rd_data,
      input rd_tweaks,
      output rd_ready,
      output rd_rsp_valid,
      output rd_rsp_entry,
      output rd_rsp_data,
      output rd_grant,
      input wr_valid,
      input wr_entry,
      input wr_keyid,
      input wr_data,
      input wr_tweaks,
      output wr_ready,
      output wr_rsp_valid,
      output wr_rsp_entry,
      output wr_rsp_data
  );
endinterface
