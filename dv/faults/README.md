# Planted faults

These are deliberate test bugs, used only to show that the tests catch real faults. Each
line of `faults.txt` is applied by `run_faults.sh` to a copy of the repository's files in
the build folder; the product is never changed and has no switch for them. A fault counts
as caught only when its test builds and then fails by a check, an assertion or the cycle
watchdog; a build error or the wall-clock limit counts as not caught.

| id | fault | caught by |
|----|-------|-----------|
| enc_matrix_bit | one bit of the GF(2^14) encoder matrix of M_1 flipped | lane_dc_t4 (parity against galois) |
| crc_fold_bit | one bit of the boot CRC fold matrix flipped | codec_vectors_boot (corrected sectors) |
| same_block_hold | the scheduler's CAM no longer holds a command behind an older one to the same block | sched_rand_boot (same-block order) |
| dropped_completion | the recovery engine never writes the completion of a read | top_smoke_boot (watchdog) |

Run: `bash dv/faults/run_faults.sh [build folder]` (not part of CI). The last result is
in the top-level README.
