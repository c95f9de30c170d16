# RAM macros of the ASAP7 platform that the RAM wrappers map to

# scv_ram_1r1w tiles onto the one-write, one-read register file. Every 1R1W user is at most 64
# words deep (the equalizer buffers and the frame delay line in both builds).
RAM_MACROS = fakeregfile_64x64
