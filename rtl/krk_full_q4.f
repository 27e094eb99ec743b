+define+KRK_QUBITS=4
-f rtl/krk_full.f
