${GM_ROOT}/rtl/macros/fakeram7_256x256.v
${GM_ROOT}/rtl/macros/fakeram7_64x256.v
${GM_ROOT}/rtl/macros/fakeram_256x64.v
${GM_ROOT}/rtl/macros/fakeram_256x128.v
