# ============================================================================
# tmr_selftest.f  3-core comparator self-test logic, for the mutant draw
# ============================================================================

# Lines that the 38-step 3-core self-test added or changed, at the commit of
# the draw: the split thirds, the row and vote selects, the split reach of
# the test loads, the verdict controls with the test mask, the flip gate of
# the alarm word and the minority check. The schedule rows, the generate
# conditions and the 2-core reach are left out.
rtl/hwd_cmp.sv          211 280 334-335 432 435 442 456 548-562 588 606 673-674 684
