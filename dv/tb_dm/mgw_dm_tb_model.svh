// Demapper model calls

import "DPI-C" function void mgw_dm_dpi_clear(input int slot);
import "DPI-C" function void mgw_dm_dpi_set_mag(input int slot, input int dim, input int index,
                                                 input int value);
import "DPI-C" function void mgw_dm_dpi_set_point(input int slot, input int label,
                                                   input int entry);
import "DPI-C" function void mgw_dm_dpi_set_shift(input int slot, input int shift);
import "DPI-C" function void mgw_dm_dpi_copy(input int dst_slot, input int src_slot);
import "DPI-C" function int mgw_dm_dpi_get_mag(input int slot, input int dim, input int index);
import "DPI-C" function int mgw_dm_dpi_get_point(input int slot, input int label);
import "DPI-C" function int mgw_dm_dpi_get_shift(input int slot);
import "DPI-C" function int mgw_dm_dpi_keep_ones(input int value);
import "DPI-C" function int mgw_dm_dpi_energy(input int slot, input int label);
import "DPI-C" function int mgw_dm_dpi_metric(input int slot, input int sym, input int label);
import "DPI-C" function int mgw_dm_dpi_llr(input int slot, input int sym, input int bit_index);
import "DPI-C" function int mgw_dm_dpi_sat(input int slot, input int sym);
import "DPI-C" function int mgw_dm_dpi_label(input int slot, input int sym);
import "DPI-C" function void mgw_dm_dpi_format(input int slot, input int format, input int seed);
import "DPI-C" function int mgw_dm_dpi_map(input int slot, input int label);
import "DPI-C" function int mgw_dm_dpi_channel(input int slot, input int label, input int snr_cdb,
                                               input int seed, input int index);

// Model slots: tests may use 0 to 3, the scoreboard keeps the rest
localparam int SLOT_SHADOW = 7;
localparam int SLOT_APPLIED = 6;
localparam int SLOT_GROUP = 4;
