// Word widths of the labeller's records, pipeline tokens and events.
`ifndef ASG_SPK_LABEL_VH
`define ASG_SPK_LABEL_VH

// region record: kind, area, balance, list B present, last row and column,
// three list slots
`define ASG_SPK_REC_W(cw, sw) (16 + (cw) + 3 * (sw))

// row-above word: disparity, kept, label, replay
`define ASG_SPK_UP_W(sw) (18 + 2 * (sw))

// root-list word: valid and root
`define ASG_SPK_ENT_W(sw) ((sw) + 1)

// pipeline token and write event, as laid out in asg_spk_label_fields.vh
`define ASG_SPK_TOKEN_W(cw, sw) (98 + 3 * (cw) + 11 * (sw))
`define ASG_SPK_EVENT_W(cw, sw) (70 + 4 * (cw) + 19 * (sw))

`endif
