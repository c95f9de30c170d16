# RAM macros of the ASAP7 platform that the RAM wrappers map to

# scv_ram_1r1w tiles onto the one-write, one-read register file, in width and in depth (the histograms
# are deeper than its 64 words). scv_ram_1rw tiles onto the 256-word or the 2,048-word one-port RAM.
# Arrays of 4,096 bits or fewer stay in flip-flops.
RAM_MACROS = fakeregfile_64x64 fakeram7_256x32 fakeram7_2048x39
RAM_DEFINE = SCV_RAM_MACROS
RAM_MODELS = syn/ram_models/ram_models.f
