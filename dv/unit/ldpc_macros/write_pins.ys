# Write and read pins of the engine's memory tiles
read_slang -D SYNTHESIS -D PBD_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions -f rtl/common/common.f -f rtl/ldpc/ldpc.f -f syn/asap7/models/models.f --top pbd_ldpc
hierarchy -check -top pbd_ldpc
blackbox fakeram7_* fakeregfile_*
proc
flatten
opt -full
tee -o build/write_pins/stat.txt stat
write_json build/write_pins/pbd_ldpc.json
