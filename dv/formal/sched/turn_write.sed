# Yosys's slang frontend takes this tier-indexed write as a driver of the whole
# vector, so the proofs read it split into its two constant-index cases
s/xpt_row_turn_uc_q\[row\*2+(row_tier0?0 : 1)\] <= row_pick_mc;/if (row_tier0) xpt_row_turn_uc_q[row*2] <= row_pick_mc;\n            else xpt_row_turn_uc_q[row*2+1] <= row_pick_mc;/
