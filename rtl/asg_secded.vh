// Check width of the extended Hamming code used by every RAM wrapper.
`ifndef ASG_SECDED_VH
`define ASG_SECDED_VH

// Hamming bits r with 2^r >= w + r + 1, plus one overall parity bit
`define ASG_SECDED_CHECK_W(w) \
  (((w) <= 1) ? 3 : ((w) <= 4) ? 4 : ((w) <= 11) ? 5 : ((w) <= 26) ? 6 : \
   ((w) <= 57) ? 7 : ((w) <= 120) ? 8 : ((w) <= 247) ? 9 : ((w) <= 502) ? 10 : 11)

`endif
