+define+MV_BUILD_PNR
-F sources.f
-F checkers.f
