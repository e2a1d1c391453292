# Coarse estimator, mutant M12: the mutated statement of pbd_coarse gives the same value as the
# original for every pair of magnitudes of its declared width. The rest of pbd_coarse is the
# same text, so every register of the unit takes the same next value.
[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_detect_pkg.sv M12_lemma.sv --top M12_lemma
prep -top M12_lemma

[files]
gold/rtl/common/pbd_pkg.sv
gold/rtl/detect/pbd_detect_pkg.sv
M12_lemma.sv
