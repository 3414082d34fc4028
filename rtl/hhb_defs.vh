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

// Each job record holds the fields in the order they are dropped, the first
// to go at the bottom. A unit passes on the ONWARD part of its input record
// and places its own results above or below it.

// job record from hhb_ctl to hhb_rsmp
`define HHB_CTL_JOB_W 376
`define HHB_CTL_JOB_CIC_R 4:0
`define HHB_CTL_JOB_HB 6:5
`define HHB_CTL_JOB_STEP 30:7
`define HHB_CTL_JOB_TIM_K1 46:31
`define HHB_CTL_JOB_TIM_K2 62:47
`define HHB_CTL_JOB_AGC_K 78:63
`define HHB_CTL_JOB_AGC_TARGET 94:79
`define HHB_CTL_JOB_AGC_FLOOR 110:95
`define HHB_CTL_JOB_UW 238:111
`define HHB_CTL_JOB_UW_LEN 245:239
`define HHB_CTL_JOB_SEARCH 251:246
`define HHB_CTL_JOB_UW_THR 267:252
`define HHB_CTL_JOB_NCW 275:268
`define HHB_CTL_JOB_PILOT_NP 287:276
`define HHB_CTL_JOB_PILOT_LP 291:288
`define HHB_CTL_JOB_PLL_K1 307:292
`define HHB_CTL_JOB_PLL_K2 323:308
`define HHB_CTL_JOB_RING 339:324
`define HHB_CTL_JOB_MOD 341:340
`define HHB_CTL_JOB_DEPTH 344:342
`define HHB_CTL_JOB_RATE 346:345
`define HHB_CTL_JOB_MAX_ITER 352:347
`define HHB_CTL_JOB_OFFSET 356:353
`define HHB_CTL_JOB_TAG 372:357
`define HHB_CTL_JOB_LATE 373
`define HHB_CTL_JOB_ZSEL 375:374
`define HHB_CTL_JOB_ONWARD 375:7

// job record from hhb_rsmp to hhb_tim
`define HHB_RSMP_JOB_W 369
`define HHB_RSMP_JOB_STEP 23:0
`define HHB_RSMP_JOB_TIM_K1 39:24
`define HHB_RSMP_JOB_TIM_K2 55:40
`define HHB_RSMP_JOB_AGC_K 71:56
`define HHB_RSMP_JOB_AGC_TARGET 87:72
`define HHB_RSMP_JOB_AGC_FLOOR 103:88
`define HHB_RSMP_JOB_UW 231:104
`define HHB_RSMP_JOB_UW_LEN 238:232
`define HHB_RSMP_JOB_SEARCH 244:239
`define HHB_RSMP_JOB_UW_THR 260:245
`define HHB_RSMP_JOB_NCW 268:261
`define HHB_RSMP_JOB_PILOT_NP 280:269
`define HHB_RSMP_JOB_PILOT_LP 284:281
`define HHB_RSMP_JOB_PLL_K1 300:285
`define HHB_RSMP_JOB_PLL_K2 316:301
`define HHB_RSMP_JOB_RING 332:317
`define HHB_RSMP_JOB_MOD 334:333
`define HHB_RSMP_JOB_DEPTH 337:335
`define HHB_RSMP_JOB_RATE 339:338
`define HHB_RSMP_JOB_MAX_ITER 345:340
`define HHB_RSMP_JOB_OFFSET 349:346
`define HHB_RSMP_JOB_TAG 365:350
`define HHB_RSMP_JOB_LATE 366
`define HHB_RSMP_JOB_ZSEL 368:367
`define HHB_RSMP_JOB_ONWARD 368:104

// job record from hhb_tim to hhb_acq
`define HHB_TIM_JOB_W 266
`define HHB_TIM_JOB_UW 127:0
`define HHB_TIM_JOB_UW_LEN 134:128
`define HHB_TIM_JOB_SEARCH 140:135
`define HHB_TIM_JOB_UW_THR 156:141
`define HHB_TIM_JOB_NCW 164:157
`define HHB_TIM_JOB_PILOT_NP 176:165
`define HHB_TIM_JOB_PILOT_LP 180:177
`define HHB_TIM_JOB_PLL_K1 196:181
`define HHB_TIM_JOB_PLL_K2 212:197
`define HHB_TIM_JOB_RING 228:213
`define HHB_TIM_JOB_MOD 230:229
`define HHB_TIM_JOB_DEPTH 233:231
`define HHB_TIM_JOB_RATE 235:234
`define HHB_TIM_JOB_MAX_ITER 241:236
`define HHB_TIM_JOB_OFFSET 245:242
`define HHB_TIM_JOB_TAG 261:246
`define HHB_TIM_JOB_LATE 262
`define HHB_TIM_JOB_ZSEL 264:263
`define HHB_TIM_JOB_OVF 265
`define HHB_TIM_JOB_ONWARD 265:157

// job record from hhb_acq to hhb_trk
`define HHB_ACQ_JOB_W 238
`define HHB_ACQ_JOB_PHASE 15:0
`define HHB_ACQ_JOB_INV_AMP 31:16
`define HHB_ACQ_JOB_NCW 39:32
`define HHB_ACQ_JOB_PILOT_NP 51:40
`define HHB_ACQ_JOB_PILOT_LP 55:52
`define HHB_ACQ_JOB_PLL_K1 71:56
`define HHB_ACQ_JOB_PLL_K2 87:72
`define HHB_ACQ_JOB_RING 103:88
`define HHB_ACQ_JOB_MOD 105:104
`define HHB_ACQ_JOB_DEPTH 108:106
`define HHB_ACQ_JOB_RATE 110:109
`define HHB_ACQ_JOB_MAX_ITER 116:111
`define HHB_ACQ_JOB_OFFSET 120:117
`define HHB_ACQ_JOB_TAG 136:121
`define HHB_ACQ_JOB_LATE 137
`define HHB_ACQ_JOB_ZSEL 139:138
`define HHB_ACQ_JOB_OVF 140
`define HHB_ACQ_JOB_NO_UW 141
`define HHB_ACQ_JOB_UW_METRIC 157:142
`define HHB_ACQ_JOB_UW_POS 173:158
`define HHB_ACQ_JOB_UW_FRAC 189:174
`define HHB_ACQ_JOB_FREQ_COARSE 205:190
`define HHB_ACQ_JOB_AMP 221:206
`define HHB_ACQ_JOB_SNR 237:222
`define HHB_ACQ_JOB_FROM_TIM 140:32
`define HHB_ACQ_JOB_ONWARD 237:104

// job record from hhb_trk to hhb_dil
`define HHB_TRK_JOB_W 134
`define HHB_TRK_JOB_MOD 1:0
`define HHB_TRK_JOB_DEPTH 4:2
`define HHB_TRK_JOB_RATE 6:5
`define HHB_TRK_JOB_MAX_ITER 12:7
`define HHB_TRK_JOB_OFFSET 16:13
`define HHB_TRK_JOB_TAG 32:17
`define HHB_TRK_JOB_LATE 33
`define HHB_TRK_JOB_ZSEL 35:34
`define HHB_TRK_JOB_OVF 36
`define HHB_TRK_JOB_NO_UW 37
`define HHB_TRK_JOB_UW_METRIC 53:38
`define HHB_TRK_JOB_UW_POS 69:54
`define HHB_TRK_JOB_UW_FRAC 85:70
`define HHB_TRK_JOB_FREQ_COARSE 101:86
`define HHB_TRK_JOB_AMP 117:102
`define HHB_TRK_JOB_SNR 133:118
`define HHB_TRK_JOB_ONWARD 133:5

// job record from hhb_dil to hhb_ldpc, or to hhb_out in the soft build
`define HHB_DIL_JOB_W 129
`define HHB_DIL_JOB_RATE 1:0
`define HHB_DIL_JOB_MAX_ITER 7:2
`define HHB_DIL_JOB_OFFSET 11:8
`define HHB_DIL_JOB_TAG 27:12
`define HHB_DIL_JOB_LATE 28
`define HHB_DIL_JOB_ZSEL 30:29
`define HHB_DIL_JOB_OVF 31
`define HHB_DIL_JOB_NO_UW 32
`define HHB_DIL_JOB_UW_METRIC 48:33
`define HHB_DIL_JOB_UW_POS 64:49
`define HHB_DIL_JOB_UW_FRAC 80:65
`define HHB_DIL_JOB_FREQ_COARSE 96:81
`define HHB_DIL_JOB_AMP 112:97
`define HHB_DIL_JOB_SNR 128:113
`define HHB_DIL_JOB_ONWARD 128:12
`define HHB_DIL_JOB_ONWARD_W 117

// job record from hhb_ldpc to hhb_out
`define HHB_DEC_JOB_W 147
`define HHB_DEC_JOB_TAG 15:0
`define HHB_DEC_JOB_LATE 16
`define HHB_DEC_JOB_ZSEL 18:17
`define HHB_DEC_JOB_OVF 19
`define HHB_DEC_JOB_NO_UW 20
`define HHB_DEC_JOB_UW_METRIC 36:21
`define HHB_DEC_JOB_UW_POS 52:37
`define HHB_DEC_JOB_UW_FRAC 68:53
`define HHB_DEC_JOB_FREQ_COARSE 84:69
`define HHB_DEC_JOB_AMP 100:85
`define HHB_DEC_JOB_SNR 116:101
`define HHB_DEC_JOB_CW_FAIL 124:117
`define HHB_DEC_JOB_ITER_MAX 130:125
`define HHB_DEC_JOB_ITER_TOTAL 146:131

// status record word 0 flags
`define HHB_ST0_TAG 15:0
`define HHB_ST0_LATE 16
`define HHB_ST0_NO_UW 17
`define HHB_ST0_TRUNC 18
`define HHB_ST0_OVF 19
`define HHB_ST0_ABORT 20
`define HHB_ST0_NCW 31:24

`endif
