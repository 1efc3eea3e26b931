+define+MV_BUILD_FORMAL
-F sources.f
-F checkers.f
