# =============================================================================
# macros.mk : PDK memory macros that the RAM wrappers can choose
# =============================================================================

JM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
            fakeram7_2048x39 fakeram_512x8 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
