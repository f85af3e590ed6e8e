XOR engine test plan
====================

The XOR engine bench (``dv/xor``, top ``tb_idn_xor``) is written from the XOR engine
chapter, never from the RTL. Expected values come from its reference model
(``xor_model``): every context as an associative array of words, zero where nothing was
accumulated since the clear, the poison flags (set by reset and the poison port, reset by a
clear) and the outstanding accumulate counts. A stream word is applied to the model at its
handshake with the engine; a read-out is compared with the model at its command's
handshake, beat by beat (header, order, ``last``, data), and its beat count is checked
eight cycles after the last one. The status vector is compared with the model once no
sweep runs. Every test runs in both configurations (``_dc``, ``_boot``) on a fixed seed
under the cycle watchdog (300,000 cycles) and with the engine's assertions.

Classes: ``xor_sb`` (failure and figure lines), ``xor_model``, ``xor_stream`` (one per
stream: queued words in order with random idle cycles, each held until accepted; counts
stalls and the cycles of the first and last handshake), ``xor_ro_sink`` (random
back-pressure on the read-out; a beat with no read-out expected fails), ``xor_test``.

=================  ===========================================================================
Test               What it checks
=================  ===========================================================================
``xor_b2b``        every context cleared by its first accumulate, four member pages each, every
                   sector index, the members alternating between the streams at full rate, so
                   both streams run on the same contexts and sector indices at once; status and
                   read-out of every context
``xor_hazard``     both streams on the same one or two words in the same cycles (200 words
                   each); one stream repeating one word 40 times back to back, then at
                   distances 2, 3 and 4 words; read-out
``xor_bp``         30 % idle cycles on both streams, random words of every context, three rounds,
                   read-out under 50 % back-pressure; accumulates cancelled before their first
                   word: count back to zero, context poisoned
``xor_clear``      clear of an idle context holding data: ``busy`` time between ``CW / 2`` and
                   ``CW / 2 + 6`` cycles, then all zero; clear by the first accumulate of a
                   stripe on a context holding data; stream words held during a clear and
                   accumulated after it
``xor_poison``     poisoned after reset (one poisoned beat, no data); poison during an
                   accumulate (member read uncorrectable) and after one (fetch error); abort by
                   poison with cancel; clear resets the poison (read-out all zero); the next
                   stripe clean
``xor_count``      count up per accumulate, down per last word; a read-out waits while
                   accumulates are open and is taken after the last one; a clear waits for two
                   cancels
``xor_reset``      reset under stream traffic on every context, and during a read-out: status
                   poisoned with count zero, no stray beat, then full accumulates and read-outs
``xor_tput``       one stream at one word per cycle with no stall (two pages: 1,024 words in
                   1,024 cycles), each stream alone, both streams together (at most 2 ``CW`` + 8
                   cycles), read-out of ``CW`` beats within ``CW + 6`` cycles of the handshake
``xor_random``     24 random operations on random contexts: accumulates of member pages with
                   their words in random order (last on the final word sent), with and without
                   clear, partial accumulates aborted by a cancel, poisons, clears and
                   read-outs; 10 and 20 % idle cycles on the streams, 30 % read-out
                   back-pressure; status and read-out of every context at the end
=================  ===========================================================================

Not in the bench: the engine's connection to the DMA, front end, registers and top level,
and the top-level rebuild tests (XOR engine chapter, Integration).
