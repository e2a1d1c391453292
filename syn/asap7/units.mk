# Units laid out by make pnr

# Every module that pbd_top instantiates, smallest first. One pbd_ldpc layout stands for both
# engines, and the stop gates and port slices are laid out at their widest instance.
LAYOUT_UNITS := \
  pbd_reset_pipe \
  pbd_skid \
  pbd_debug_read_gate \
  pbd_debug_write_gate \
  pbd_debug_gate \
  pbd_decsched \
  pbd_debug \
  pbd_ingest \
  pbd_csr \
  pbd_timeplan \
  pbd_output \
  pbd_pool \
  pbd_coarse \
  pbd_raterec \
  pbd_track \
  pbd_symdp \
  pbd_demap \
  pbd_ldpc \
  pbd_detect

# Parameters of each layout as "NAME VALUE ...", empty for the full size

# Instances of pbd_top, the widest where it has several: the write data slice, the engines'
# hard-decision gates and the AXI address gates
UNIT_PARAMS_pbd_debug := UNGATED 19
UNIT_PARAMS_pbd_skid := DATA_W 145
UNIT_PARAMS_pbd_debug_gate := DATA_W 205 HAS_BURST 1 HAS_CHUNK 1
UNIT_PARAMS_pbd_debug_read_gate := DATA_W 76
UNIT_PARAMS_pbd_debug_write_gate := DATA_W 76

# Flow settings of units whose pins or cells need a larger core than config.mk gives them: the
# reset pipeline's core at 40% is narrower than one flop, and the widest stop gate has more pins
# than the perimeter of its core holds
UNIT_FLOW_pbd_reset_pipe := CORE_UTILIZATION=5
UNIT_FLOW_pbd_debug_gate := CORE_UTILIZATION=20

# Reduced sizes of the units past 40,000 cells
UNIT_PARAMS_pbd_timeplan := CONTEXTS 8 CARRIERS 2 DESC_FIFO_DEPTH 2
UNIT_PARAMS_pbd_output := OUTCOME_SOURCES 2 CONTEXTS 4 REPORT_DEPTH 2 OUTSTANDING 2 BEAT_DEPTH 2
UNIT_PARAMS_pbd_pool := CONTEXTS 4 CARRIERS 2 WORD_QUEUE_DEPTH 8 OPEN_QUEUE_DEPTH 2 READ_QUEUE_DEPTH 4
UNIT_PARAMS_pbd_coarse :=
UNIT_PARAMS_pbd_raterec := BUFFERS 4 CONTEXTS 4 COLUMN_LANES 16
UNIT_PARAMS_pbd_track :=
UNIT_PARAMS_pbd_symdp :=
UNIT_PARAMS_pbd_demap :=
UNIT_PARAMS_pbd_ldpc := LANES 16 SLOTS 2 CHUNKS 16
UNIT_PARAMS_pbd_detect := LAGS 9 CARRIERS 2 CONTEXTS 4 OUTSTANDING 4
