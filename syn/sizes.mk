# Reduced builds for layout, as defines given to synthesis and to the
# reference of the equivalence check, one variable a unit.

# The scheduler at full size is past 700,000 cells. 32 streams is the
# smallest build whose stream groups of 16 still elaborate.
VT_SIZE_DEFINES_vt_sched = VT_TX_STREAMS=32 VT_TX_SID_W=5

# The frame builder is laid out at full size. Its cells are in the 512-bit
# beat path, and fewer streams only move the modifier state out of its RAM
# macro into flip-flops (91,830 cells at 32 streams against 78,467 at 256).
