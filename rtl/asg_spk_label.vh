// Word widths of the labeller's records, pipeline tokens and events.
`ifndef ASG_SPK_LABEL_VH
`define ASG_SPK_LABEL_VH

// region record: kind, area, balance, list B present, last row and column,
// three list slots and the root slot
`define ASG_SPK_REC_W(cw, sw) (16 + (cw) + 4 * (sw))

// row-above word: disparity, kept, label entry, replay
`define ASG_SPK_UP_W(ew) (18 + 2 * (ew))

// root-list word: valid and entry
`define ASG_SPK_ENT_W(ew) ((ew) + 1)

// pipeline token and write event, as laid out in asg_spk_label_fields.vh
`define ASG_SPK_TOKEN_W(cw, sw, ew) (98 + 3 * (cw) + 8 * (sw) + 5 * (ew))
`define ASG_SPK_EVENT_W(cw, sw, ew) (70 + 4 * (cw) + 16 * (sw) + 7 * (ew))

// entries of the record pool
`define ASG_SPK_POOL(max_width) (2 * (max_width) + 64)

`endif
