# Lag correlator, mutant M11: the bank load loop of pbd_detect_correlator with the mutated lane
# bound leaves the bank as the original does for every accumulator and previous bank value,
# because the extra lane lies outside the packed lane range and its write is dropped. The rest
# of pbd_detect_correlator is the same text, so every register takes the same next value.
[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_detect_pkg.sv M11_lemma.sv --top M11_lemma
prep -top M11_lemma

[files]
gold/rtl/common/pbd_pkg.sv
gold/rtl/detect/pbd_detect_pkg.sv
M11_lemma.sv
