+define+MV_BUILD_LARGE
-F sources.f
-F checkers.f
