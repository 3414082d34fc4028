`ifndef HHB_DEFS_VH
`define HHB_DEFS_VH

// build selection
`define HHB_BUILD_HUB 1
`define HHB_BUILD_SOFT 0

// stream beat kinds
`define HHB_KIND_W 3
`define HHB_KIND_DATA 3'd0
`define HHB_KIND_SOB 3'd1
`define HHB_KIND_EOB 3'd2
`define HHB_KIND_SOR 3'd3
`define HHB_KIND_CWE 3'd4
`define HHB_KIND_EOP 3'd5

// stream data widths
`define HHB_TAG_W 16
`define HHB_IQ_W 32
`define HHB_SAMPLE_W 16
`define HHB_LLR_W 6
`define HHB_LLR_MAX 31
`define HHB_LLR_BEAT_W 24
`define HHB_LANES 128
`define HHB_CW_BEAT_W 768
`define HHB_DEC_BEAT_W 128
`define HHB_BASE_COLS 24

// codeword end beat on the decoded stream
`define HHB_CWE_ITER 5:0
`define HHB_CWE_PASS 8

// modulation, code rate and lifting size codes
`define HHB_MOD_QPSK 2'd0
`define HHB_MOD_8PSK 2'd1
`define HHB_MOD_16APSK 2'd2
`define HHB_RATE_1_2 2'd0
`define HHB_RATE_2_3 2'd1
`define HHB_RATE_3_4 2'd2
`define HHB_RATE_5_6 2'd3
`define HHB_Z_32 2'd0
`define HHB_Z_64 2'd1
`define HHB_Z_128 2'd2

// fixed loop and replay constants
`define HHB_TIM_LOOP_DELAY 8
`define HHB_PLL_LOOP_DELAY 2
`define HHB_REPLAY_LEAD 8
`define HHB_STATUS_WORDS 6
`define HHB_SOFT_RESET_CYCLES 64

// job record: descriptor part
`define HHB_JOB_W 544
`define HHB_JOB_TAG 15:0
`define HHB_JOB_CIC_R 20:16
`define HHB_JOB_HB 22:21
`define HHB_JOB_STEP 46:23
`define HHB_JOB_MOD 48:47
`define HHB_JOB_RATE 50:49
`define HHB_JOB_ZSEL 52:51
`define HHB_JOB_DEPTH 55:53
`define HHB_JOB_UW_LEN 62:56
`define HHB_JOB_SEARCH 68:63
`define HHB_JOB_NCW 76:69
`define HHB_JOB_PILOT_NP 88:77
`define HHB_JOB_PILOT_LP 92:89
`define HHB_JOB_UW 220:93

// job record: settings taken when the burst starts
`define HHB_JOB_TIM_K1 236:221
`define HHB_JOB_TIM_K2 252:237
`define HHB_JOB_AGC_K 268:253
`define HHB_JOB_AGC_TARGET 284:269
`define HHB_JOB_AGC_FLOOR 300:285
`define HHB_JOB_PLL_K1 316:301
`define HHB_JOB_PLL_K2 332:317
`define HHB_JOB_UW_THR 348:333
`define HHB_JOB_RING 364:349
`define HHB_JOB_MAX_ITER 370:365
`define HHB_JOB_OFFSET 374:371

// job record: results appended on the way
`define HHB_JOB_LATE 375
`define HHB_JOB_NO_UW 376
`define HHB_JOB_OVF 377
`define HHB_JOB_UW_METRIC 393:378
`define HHB_JOB_UW_POS 409:394
`define HHB_JOB_UW_FRAC 425:410
`define HHB_JOB_FREQ_COARSE 441:426
`define HHB_JOB_PHASE 457:442
`define HHB_JOB_AMP 473:458
`define HHB_JOB_INV_AMP 489:474
`define HHB_JOB_SNR 505:490
`define HHB_JOB_CW_FAIL 513:506
`define HHB_JOB_ITER_MAX 519:514
`define HHB_JOB_ITER_TOTAL 535:520
`define HHB_JOB_CW_DONE 543:536

// status record word 0 flags
`define HHB_ST0_TAG 15:0
`define HHB_ST0_LATE 16
`define HHB_ST0_NO_UW 17
`define HHB_ST0_TRUNC 18
`define HHB_ST0_OVF 19
`define HHB_ST0_ABORT 20
`define HHB_ST0_NCW 31:24

`endif
