+define+MV_BUILD_SMALL
-F sources.f
-F checkers.f
