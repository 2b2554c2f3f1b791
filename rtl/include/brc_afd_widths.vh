`ifndef BRC_AFD_WIDTHS_VH
`define BRC_AFD_WIDTHS_VH

// Unit port headers are read before the module body, so the widths are
// macros here and the localparam file takes its widths from them. The entry,
// row, rate, operation and result widths are also built up from their fields
// there. Lint fails on any difference, because every port is connected to a
// signal declared with the localparam. The EPOCH_W terms expand in the
// header of the module that uses them.

// descriptor and flow
`define AFD_SIG_W 64
`define AFD_CLS_W 3
`define AFD_NUM_CLS 8
`define AFD_LEN_W 14
`define AFD_SET_W 12
`define AFD_WAY_W 2
`define AFD_NUM_WAYS 4
`define AFD_FLOW_W 14
`define AFD_TAG_W 52
`define AFD_GEN_W 8
`define AFD_PROF_W 4
`define AFD_NUM_PROF 16

// rate and fair share
`define AFD_CNT_W 28
`define AFD_KSH_W 3
`define AFD_AR_W 24
`define AFD_WEIGHT_W 16
`define AFD_FLOOR_W 21
`define AFD_QD_W 24
`define AFD_SHIFT_W 4
`define AFD_TUPD_W 24
`define AFD_LFSR_W 16
`define AFD_SEED_W 31
`define AFD_AGE_W 8

// apb completer
`define AFD_APB_ADDR_W 12
`define AFD_APB_DATA_W 32
`define AFD_APB_STRB_W 4
`define AFD_APB_PROT_W 3

// statistics
`define AFD_PKT_CNT_W 40
`define AFD_BYTE_CNT_W 48

// table entry and rate record
`define AFD_ENTRY_W (3 + `AFD_CLS_W + `AFD_PROF_W + `AFD_TAG_W + EPOCH_W + 2 * `AFD_CNT_W)
`define AFD_ROW_W (`AFD_NUM_WAYS * `AFD_ENTRY_W)
`define AFD_RATE_W (EPOCH_W + 2 * `AFD_CNT_W)

// operation and result words
`define AFD_OPK_W 4
`define AFD_OP_W (161 + EPOCH_W)
`define AFD_RS_W 148

`endif
