// Reference model calls

import "DPI-C" function int mgw_model_store_llr(
  input int x,
  input int scale
);

import "DPI-C" function void mgw_model_lane(
  input  int  lcfg   [8],
  input  byte ch     [256],
  input  byte st_in  [256],
  output byte st_out [256],
  output int  flags  [8]
);

import "DPI-C" mgw_model_decode_dpi = function void mgw_model_decode(
  input  int  cfg  [24],
  input  byte in   [],
  output byte info [],
  output int  res  [24]
);

import "DPI-C" function int mgw_model_status(
  input int res [24],
  input int seq
);

import "DPI-C" mgw_model_encode_dpi = function void mgw_model_encode(
  input  byte info [],
  output byte code []
);

import "DPI-C" mgw_model_channel_dpi = function void mgw_model_channel(
  input  int  kind,
  input  int  snr_cdb,
  input  int  seed,
  output byte code [],
  output byte llr  []
);

// Staircase model calls

import "DPI-C" function void mgw_sc_reset();

import "DPI-C" mgw_sc_push_dpi = function int mgw_sc_push(
  input byte llr         [],
  input int  cfg         [24],
  input int  seq,
  input int  chain_start
);

import "DPI-C" function int mgw_sc_end_chain();

import "DPI-C" mgw_sc_pop_dpi = function int mgw_sc_pop(
  output byte info [],
  output int  res  [24]
);

import "DPI-C" mgw_sc_decisions_dpi = function void mgw_sc_decisions(output byte h[]);

import "DPI-C" function void mgw_sc_counters(output int cnt[16]);

import "DPI-C" mgw_sc_encode_block_dpi = function void mgw_sc_encode_block(
  input  byte prev [],
  input  byte info [],
  output byte code []
);

import "DPI-C" mgw_sc_encode_dpi = function void mgw_sc_encode(
  input  byte info   [],
  input  int  blocks,
  output byte code   []
);

import "DPI-C" mgw_sc_channel_dpi = function void mgw_sc_channel(
  input  byte code    [],
  input  int  snr_cdb,
  input  int  seed,
  output byte llr     []
);

import "DPI-C" mgw_sc_chain_dpi = function void mgw_sc_chain(
  input  int  blocks,
  input  int  snr_cdb,
  input  int  seed,
  output byte info    [],
  output byte code    [],
  output byte llr     []
);
